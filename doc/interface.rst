Thornbill-PHY interface specification
=====================================

Thornbill-PHY trains and tracks the timing of a four-channel, 64-bit
LPDDR5X PHY. It sits between the memory controller, the analog PHY and an
APB4 configuration port. Every code the analog PHY needs (read and write
delay per pin, read Vref, read gate, read latency, WCK-to-CK and CA delay)
is held in flops inside the block and driven straight to the PHY, so the
block alone decides when a code may change.

This document specifies what is seen at the ports and registers of
``thn_top``. It is written so that a testbench and a reference model can be
built from it without reading the RTL. Where this document and the RTL
disagree, this document decides which one is fixed.

Sizes and build parameters
--------------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Note
   * - channels
     - 4
     - lanes 2c and 2c+1 belong to channel c
   * - lanes
     - 8
     - nine pins per lane: DQ0 to DQ7, then DMI as pin 8
   * - pins
     - 72
     - pin index p = lane * 9 + pin in lane
   * - UI per pin per core cycle
     - 16
     - 144 bits per lane per cycle, 1,152 bits in all
   * - ranks
     - ``NUM_RANKS``, 2 or 1
     - the rank dimension of every per-rank port follows it
   * - set points (FSP)
     - 4
     -
   * - sequence table
     - 128 entries of 128 bits
     -

Three parameters trim the build:

* ``NUM_RANKS = 1`` removes the second rank.
* ``PER_BIT_DESKEW = 0`` keeps one read and one write code per lane. The
  lane's code is driven onto all nine pins of the lane.
* ``INBAND_TRACKING = 0`` removes the early/late loop filters. Oscillator
  tracking remains.

The shipped builds are the default (2, 1, 1) and the minimal build
(1, 0, 0). The ports keep their per-pin shape in every build.

Code formats
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Width
     - Format
   * - read and write delay, gate position, WCK-to-CK, CA
     - 10
     - bits 9:6 whole UI, bits 5:0 fine steps of 1/64 UI. The code is one
       linear number from 0 to 1023, and one fine step is a change of one
       on it. A code never wraps.
   * - read Vref, DRAM write Vref
     - 7
     - 0 to 127, linear
   * - read latency
     - 6
     - core cycles
   * - window margin
     - 7
     - fine steps, saturating at 127

A lane's 144 data bits are ordered by UI, then pin: bit ``ui * 9 + pin``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Content
   * - core
     - ``i_clk``, 575 MHz
     - ``i_rst_n``
     - every unit, the register file, the live codes
   * - APB
     - ``i_pclk``, up to 200 MHz, may stop
     - ``i_presetn``
     - the APB half of the register bridge
   * - always-on
     - ``i_clk``
     - ``i_aon_rst_n``
     - retention flags of the set-point store (not built yet)

All resets are synchronous and active low. Each reset input must be held
low for at least 4 cycles of ``i_clk`` and 4 cycles of ``i_pclk`` (while
``i_pclk`` runs). The block is in reset from the first cycle in which
``i_rst_n`` is low, and it leaves reset 2 cycles after ``i_rst_n`` rises.

Core reset alone
   Every code, register and state machine returns to its reset value,
   including the table-window staging register. The sequence table keeps
   its contents, because it is an SRAM on the retention supply. An APB access that starts
   while the APB side sees the core in reset completes with PSLVERR, reads
   0 and has no effect. An access in flight when the core reset starts
   completes normally if the core had already carried it out, and
   otherwise with PSLVERR and no effect. A table entry is never partly
   written. A core
   reset is not an abort: codes go to their reset values, not to the last
   committed set.

APB reset alone
   Only the APB half of the bridge is reset. The core keeps running,
   including a training sequence. An access that the core side had already
   taken is carried out there and its response is dropped. An access that
   the core side had not yet seen has no effect. After the APB reset ends,
   PREADY stays low on the first access until the bridge is idle, then
   the access completes normally.

Stopping ``i_pclk``
   Stops nothing in the core. An access cannot be in flight while the clock
   is stopped, since the APB master also stops.

First access after a reset
   An access that starts within 4 ``i_pclk`` cycles after the core leaves
   reset may complete with PSLVERR (the reset is still seen through the
   synchronizer). An access that starts 8 or more ``i_pclk`` cycles after
   it is carried out normally. Between the two, either outcome is allowed.
   The first access after an APB reset is carried out normally, with wait
   states as described above.

Ports
-----

APB4
~~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``, ``o_pready``,
``o_prdata[31:0]`` and ``o_pslverr`` follow AMBA APB4. PREADY is low while
an access crosses into the core, typically 6 to 10 ``i_pclk`` cycles at
200 MHz. PSTRB selects the written bytes. PPROT is ignored.

PHY update
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``o_phyupd_req``
     - out
     - the block asks for an update window. Once raised it stays up until
       ``i_phyupd_ack`` is seen.
   * - ``o_phyupd_type[1:0]``
     - out
     - the programmed update type (UPD_CFG), stable while the request is up
   * - ``i_phyupd_ack``
     - in
     - the controller grants the window. Its first high cycle is the grant.
       The controller keeps it high until the request drops, then drops it.

Controller update
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_ctrlupd_req``
     - in
     - the controller offers an update window. It is held until the
       block's acknowledge has dropped.
   * - ``i_ctrlupd_fsp[1:0]``
     - in
     - the set point the controller will run after the window. Stable while
       the request is up. A value other than the live FSP is a set-point
       switch.
   * - ``o_ctrlupd_ack``
     - out
     - the block takes the window. Its first high cycle is the grant. The
       block drops it itself.

Low power
~~~~~~~~~

``i_lp_req`` is held by the controller for the whole low-power period.
``i_lp_wakeup[3:0]`` gives its depth. ``o_lp_ack`` is raised when the block
accepts the request and dropped in the cycle after ``i_lp_req`` drops.

Training command
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``o_trn_req``
     - out
     - the block asks to borrow the command bus. Held until the block has
       finished, including every exit sub-sequence.
   * - ``i_trn_gnt``
     - in
     - the controller hands over the bus. It stays high until
       ``o_trn_req`` drops, then drops. The block issues frames only while
       both are high.
   * - ``o_trn_ca[c][27:0]``
     - out
     - the CA frame of channel c: two CK cycles, both edges, seven CA bits
       each. The bit order is the table's, and the block knows no command
       encoding.
   * - ``o_trn_cs[c][r][1:0]``
     - out
     - CS of rank r on channel c, one bit per CK of the frame
   * - ``o_trn_valid[c]``
     - out
     - a frame is on channel c in this cycle

Write data and raw capture
~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_wr_data[l]`` (144 bits) and ``o_wr_en[l]`` carry one burst of lane l
per cycle. ``o_raw_req[l]`` asks the PHY for one beat of ungated DQ
samples. Both are used by the write eye, CA training and WCK leveling,
which are not built yet, and stay low in this release.

Read data
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_rd_data[l][143:0]``
     - in
     - one beat (a whole burst, 16 UI of 9 pins) of lane l
   * - ``i_rd_valid[l]``
     - in
     - the beat is valid. Beats return in command order per lane, after
       the PHY's own gate and latency alignment.
   * - ``i_rd_capture[l]``
     - in
     - the beat is a raw capture, not a read burst
   * - ``i_rd_rank[l]``
     - in
     - the rank the beat came from
   * - ``i_rd_early[l][8:0]``, ``i_rd_late[l][8:0]``
     - in
     - edge-sampler bits of the beat, per pin (used by in-band tracking,
       not built yet)
   * - ``i_preamble[l]``
     - in
     - preamble detect (used by gate training, not built yet)

The PHY returns read beats for every read on the bus, including the
controller's own traffic. The block compares only the beats of its own
training reads, which it matches in command order.

Codes
~~~~~

Every code port is a register. Per rank r below ``NUM_RANKS``:

.. list-table::
   :header-rows: 1

   * - Port
     - Shape
     - Reset value
   * - ``o_rd_code[r][p]``
     - 10 bits per pin
     - 0
   * - ``o_wr_code[r][p]``
     - 10 bits per pin
     - 0
   * - ``o_rd_vref[r][l]``
     - 7 bits per lane
     - 64
   * - ``o_gate_code[r][l]``
     - 10 bits per lane
     - 0
   * - ``o_rd_lat[r][l]``
     - 6 bits per lane
     - 0
   * - ``o_wck_code[r][l]``
     - 10 bits per lane
     - 0
   * - ``o_ca_code[r][c]``
     - 10 bits per channel
     - 0

The DRAM write Vref of each lane and rank (reset value 64) is held inside
the block and reaches the DRAM only through mode-register writes in the
sequence table.

Status
~~~~~~

``o_intr[4:0]`` has one level per interrupt source (see Interrupts).
``o_clk_en[5:0]`` shows the clock enables of the gated units, bit 0
thn_seq, 1 thn_patgen, 2 thn_cmp, 3 thn_eye, 4 thn_lvl and 5 thn_gate.
It is meant for power monitoring and for the clock-gating target.

Register map
------------

Offsets are in bytes. An access to an unmapped or misaligned address
completes with PSLVERR, has no effect and reads 0. A write to a read-only
register completes with PSLVERR and has no effect. A refused write is
refused whatever its PSTRB, and every write and every refused access
returns PRDATA 0. Reset values are in
brackets. RW1C is write-one-to-clear, WO reads as 0.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:0] 0x54480100
   * - 0x004
     - CTRL
     - WO
     - [0] START, [1] ABORT, [2] RESUME. Writing 1 issues the command once.
   * - 0x008
     - STATUS
     - RO
     - [0] busy, [1] bus held, [2] aborted, [3] lock, [10:4] current entry,
       [21:16] passed steps, [25:24] live FSP, [31:28] FSP valid bits
   * - 0x00C
     - LOCK
     - RW
     - [0] lock [0]. Writing 1 sets it. Only a core reset clears it.
   * - 0x010
     - INTR_STATE
     - RW1C
     - [4:0] one bit per interrupt source [0]
   * - 0x014
     - INTR_ENABLE
     - RW
     - [4:0] [0]
   * - 0x018
     - INTR_TEST
     - WO
     - [4:0] writing 1 sets the INTR_STATE bit
   * - 0x01C
     - ERR_INFO
     - RO
     - [3:0] cause, [14:8] entry, [22:16] pin
   * - 0x020
     - SEQ_CFG
     - RW, locked
     - [6:0] start entry [0], [31:16] read timeout in cycles [1024]
   * - 0x024
     - SUBSEQ
     - RW, locked
     - [6:0] oscillator start entry, [14:8] oscillator read entry,
       [22:16] re-measure entry, [30:24] retrain entry [all 0]
   * - 0x028
     - UPD_CFG
     - RW, locked
     - [1:0] PHY-update type [0], [31:16] batching age in cycles [2048]
   * - 0x02C
     - UPD_BOUND
     - RW, locked
     - byte n: window bound in cycles of update type n [8 each]
   * - 0x030
     - TRACK_CFG
     - RW, locked
     - [0] in-band enable [0], [1] oscillator enable [0], [2] retrain
       enable [0], [13:8] guard band [4], [23:16] early/late threshold
       [16], [31:24] hysteresis [4]
   * - 0x034
     - OSC_CFG
     - RW, locked
     - [15:0] oscillator interval [8192], [31:16] oscillator run time [512]
   * - 0x038
     - OSC_THR
     - RW, locked
     - [7:0] step threshold [8], [27:16] retrain threshold [64]
   * - 0x03C
     - LP_CFG
     - RW, locked
     - [3:0] collapse threshold [8]
   * - 0x040
     - RDC_CFG
     - RW, locked
     - [15:0] RDC pattern [0x5A3C], [24:16] RDC invert mask [0]
   * - 0x044
     - PAT_CFG
     - RW, locked
     - [1:0] DMI mode [0], [31:16] data-mask pattern [0]
   * - 0x048
     - FIXED_CFG
     - RW, locked
     - [15:0] fixed pattern [0], [24:16] fixed invert mask [0]
   * - 0x060 + 4n
     - PRBS_SEED n
     - RW, locked
     - [30:0] PRBS seed of lane n [0x5EED0 + n]
   * - 0x080 + 16p
     - PROFILE p word 0
     - RW, locked
     - [9:0] delay start [0], [21:16] delay step [8], [29:24] delay
       count [16]
   * - 0x084 + 16p
     - PROFILE p word 1
     - RW, locked
     - [6:0] Vref start [32], [11:8] Vref step [4], [21:16] Vref count [16]
   * - 0x088 + 16p
     - PROFILE p word 2
     - RW, locked
     - [6:0] minimum margin [8], [15:8] settle cycles [8], [22:16] Vref-set
       entry [0]
   * - 0x08C + 16p
     - PROFILE p word 3
     - RW, locked
     - reserved, reads 0, writes ignored without error while unlocked
   * - 0x100
     - RES_SEL
     - RW
     - [6:0] pin [0], [8] rank [0]. A pin above 71 is refused with PSLVERR.
   * - 0x104
     - RES_CODE
     - RO
     - [9:0] read code, [25:16] write code of the selected pin and rank
   * - 0x108
     - RES_RD_WIN
     - RO
     - [6:0] left margin, [14:8] right margin, [22:16] the smaller of the
       two, [24] two-region flag, of the read window
   * - 0x10C
     - RES_WR_WIN
     - RO
     - [6:0] left, [14:8] right, [22:16] smaller margin of the write window
   * - 0x110
     - RES_LANE
     - RO
     - of the selected pin's lane: [6:0] read Vref, [14:8] DRAM write Vref,
       [21:16] read latency
   * - 0x114
     - RES_LANE2
     - RO
     - [9:0] gate code, [19:10] WCK code of the lane, [29:20] CA code of
       the lane's channel
   * - 0x118
     - RES_ERRCNT
     - RO
     - [15:0] error count of the selected pin. The rank bit is ignored,
       also for a rank at or above ``NUM_RANKS``.
   * - 0x11C
     - TRAIN_CYCLES
     - RO
     - core cycles from the last accepted START until the sequence ended,
       saturating
   * - 0x120
     - MRR_DATA
     - RO
     - [7:0] last mode-register read value, [8] a value has been captured
       since reset
   * - 0x124
     - FSP_STATUS
     - RO
     - [1:0] live FSP, [7:4] FSP valid bits
   * - 0x800 + 16i + 4w
     - TABLE entry i word w
     - RW, locked
     - the sequence table, see below

Configuration shadowing
   APB writes go to a written copy. The copy that the units use loads from
   it in every cycle in which no sequence or sub-sequence runs
   (STATUS.busy low). A sequence therefore runs with the configuration it
   started with, and a write during it takes effect when it ends.

Lock
   While LOCK is set, a write to any register marked "locked" or to the
   table completes with PSLVERR and has no effect. CTRL, LOCK, the
   interrupt registers and RES_SEL stay writable, and reads are
   unaffected. Training, traffic and tracking continue unchanged.

Table window
   A write of words 0 to 2 of an entry goes to a 128-bit staging register
   (PSTRB applies). A write of word 3 merges it into the staging register
   and writes the whole staged entry into the table. Firmware therefore
   writes the four words of an entry in order, word 3 last. A refused
   word-3 write leaves the staging register unchanged. A read of any
   word reads the entry from the table. While a sequence or sub-sequence
   runs, every table access completes with PSLVERR and has no effect.

Results
   RES_SEL selects a pin and rank. The RES registers then read the live
   values of that pin, its lane and its channel. A rank at or above
   ``NUM_RANKS`` reads as 0, except in RES_ERRCNT. Margins are the distance
   from the live code to the last measured window edges, saturated to 0
   to 127.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Set when
   * - 0
     - SEQ_DONE
     - a sequence reaches its END
   * - 1
     - SEQ_ERROR
     - a sequence stops on a step error or an abort (cause in ERR_INFO)
   * - 2
     - RETRAIN
     - a write step would leave its window, or the oscillator passed the
       retrain threshold (tracking, not built yet)
   * - 3
     - CFG_ERROR
     - a PHY update is due but the programmed window bound of its type is
       below 4 cycles, so no request is raised
   * - 4
     - FSP_UNTRAINED
     - a set-point switch made an untrained FSP live

``o_intr[n]`` is INTR_STATE[n] and INTR_ENABLE[n]. An event
and a clearing write of the same bit in the same cycle leave the bit set.

Sequence table
--------------

Each entry is 128 bits, read by firmware and written as four 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - step kind, see below
   * - 5:4
     - rank mask
     - the entry runs once per rank whose bit is set, in ascending order.
       Ranks at or above ``NUM_RANKS`` are skipped.
   * - 13:6
     - lane mask
     - lanes measured, and channels addressed (a channel is addressed when
       either of its lanes is set)
   * - 19:14
     - dependency mask
     - search kinds that must have passed in this sequence: bit 0 CA
       training, 1 WCK leveling, 2 gate, 3 read latency, 4 read eye, 5
       write eye
   * - 23:20
     - pattern
     - 0 RDC, 1 PRBS7, 2 PRBS15, 3 PRBS23, 4 PRBS31, 5 walking one,
       6 walking zero, 7 fixed, 8 address
   * - 27:24
     - bursts
     - bursts per measurement point (1 to 15), 0 counts as 1
   * - 29:28
     - profile
     - search profile index
   * - 31:30
     - CS
     - the CS bits of the frame, one per CK
   * - 59:32
     - frame
     - the CA frame. For a search step, the frame of its read bursts.
   * - 62:60
     - operand source
     - 0 none, 1 committed DRAM write Vref of the channel's even lane,
       2 of its odd lane, 3 trial write Vref of the even lane, 4 of the odd
       lane. 5 to 7 are illegal.
   * - 63
     - reserved
     - 0
   * - 91:64
     - aux
     - operand deposit mask, or the write frame of a write-eye step
   * - 95:92
     - reserved
     - 0
   * - 111:96
     - wait
     - cycles from the frame to the next frame or entry
   * - 117:112
     - data latency
     - cycles from a write frame to its data, or from a frame to its raw
       capture request
   * - 124:118
     - exit entry
     - first entry of the search step's exit sub-sequence
   * - 126:125
     - MRR destination
     - 0 MRR_DATA register, 1 oscillator count low byte, 2 high byte
   * - 127
     - reserved
     - 0

Step kinds
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Kind
     - Name
     - Action
   * - 0
     - END
     - ends a sub-sequence, or ends the sequence (SEQ_DONE)
   * - 1
     - CMD
     - one frame per rank in the rank mask on every addressed channel,
       with the operand deposited
   * - 2
     - MRR
     - as CMD, then the read result is captured (see below)
   * - 3
     - WAIT
     - no frame, waits ``wait`` cycles
   * - 4
     - SAVE
     - not built yet, step error UNSUPPORTED
   * - 5 to 8
     - CA training, WCK leveling, gate, read latency
     - not built yet, step error UNSUPPORTED
   * - 9
     - RD_EYE
     - read-eye search step, see Read-eye search
   * - 10
     - WR_EYE
     - not built yet, step error UNSUPPORTED
   * - 11 to 15
     -
     - step error ILLEGAL

Frames
   A frame of channel c for rank r drives ``o_trn_valid[c]`` for one cycle
   with ``o_trn_ca[c]`` and ``o_trn_cs[c][r]`` equal to the CS field. The
   CS bits of other ranks are 0. All addressed channels receive their
   frames in the same cycle. After a frame, the next frame of the same
   entry or of the next entry leaves no earlier than ``wait + 1`` cycles
   later. The exact spacing beyond that minimum is not specified.

Operand deposit
   When the operand source is not 0, the operand of channel c and rank r
   is zero-extended to 28 bits and its bits are placed, lowest bit first,
   into the frame positions where the deposit mask is 1, from mask bit 0
   upward. Frame bits where the mask is 0 are sent unchanged. Example:
   mask 0x0000F0C and operand 0x2D (101101) give frame bits 2, 3, 8, 9,
   10, 11 the values 1, 0, 1, 1, 0, 1.

Mode-register reads
   The result of an MRR comes back as a read beat of the channel. It is
   taken from the lowest lane set in the lane mask (lane L): bit n of the
   value is UI 0 of DQ n of lane L. The beat on the other lane of the
   channel is ignored. One value is captured per rank, in rank order. A
   value that has not arrived ``read timeout`` cycles after its frame is
   the step error MRR_TIMEOUT.

Sequence control
~~~~~~~~~~~~~~~~

START
   Accepted only when no sequence or sub-sequence runs, no set-point
   switch is pending and no low-power request is acknowledged. Otherwise
   it is ignored. The sequence starts at SEQ_CFG's start entry, with the
   passed-step record, the aborted flag and the error fields cleared, and
   the error counters of every pin cleared.

Bus borrowing
   The block raises ``o_trn_req`` at START and issues its first frame
   once ``i_trn_gnt`` is high. It keeps the request until the sequence has
   ended, including the exit sub-sequence of an aborted or failed step.
   STATUS.busy falls once ``i_trn_gnt`` has dropped after the request.
   The block never drops ``o_trn_req`` before its grant. A sequence
   aborted while its request waits drops the request in the cycle after
   ``i_trn_gnt`` rises, without issuing a frame. A request that has not
   been granted does not hold the bus, so controller updates are still
   acknowledged while it waits, and no frame is issued while
   ``o_ctrlupd_ack`` is high.

Entries run strictly in table order. A sequence that runs past entry 127
without an END stops with the step error ILLEGAL.

Sub-sequences
   A search step names the first entry of its exit sub-sequence. It runs
   after the last rank of the step has passed, after a step failure and
   after an abort, before the bus is released. It puts the DRAM back in
   normal operation. Only END, CMD, MRR and WAIT are legal in a
   sub-sequence. Any other kind ends it at once with the step error
   ILLEGAL.

Empty lane mask
   A search step with an empty lane mask stops the sequence with the step
   error ILLEGAL before anything is issued.

Dependencies
   A search step whose dependency mask is not a subset of the passed-step
   record stops the sequence with the step error DEP_UNMET before anything
   is issued, and no exit sub-sequence runs.

Search profiles
---------------

Four profiles, each with these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - delay start
     - 0 to 1023
     - first coarse delay code
   * - delay step
     - 1 to 63
     - coarse delay step, and the span of each fine edge scan
   * - delay count
     - 1 to 32
     - coarse delay points per row
   * - Vref start
     - 0 to 127
     - first coarse Vref row
   * - Vref step
     - 0 to 15
     - coarse Vref step. 0 is legal only with a Vref count of 1.
   * - Vref count
     - 1 to 63
     - coarse Vref rows
   * - minimum margin
     - 0 to 127
     - each pin needs at least this margin on both sides of its new code
   * - settle
     - 0 to 255
     - cycles between a trial-code change and the first burst; values
       below 4 act as 4
   * - Vref-set entry
     - 0 to 127
     - write eye only

A profile whose last coarse delay passes 1023, whose last Vref row passes
127, or whose fields are outside these ranges stops the step with the
step error PROFILE before any point is measured.

Read-eye search
---------------

A read-eye step measures every pin of every lane in its lane mask in
parallel, for one rank at a time. Let d_j = delay start + j * delay step
(j from 0 to delay count - 1) and v_i = Vref start + i * Vref step.

Measurement point
   A point sets a trial read code on each pin and a trial read Vref on
   each lane of the step's rank and lane mask. The other lanes and ranks
   keep their live codes. After the settle time the block issues
   ``bursts`` read bursts back to back (one per cycle, the entry's frame
   with the rank's CS, on every addressed channel), compares every
   returned beat of both lanes of each addressed channel with the expected
   pattern, and votes per pin: a pin passes the point when more of its
   bursts passed than failed. A burst fails on a pin when any of the
   pin's 16 UI differs from the expected bit where the compare mask is 1.
   Points are measured one at a time. A point whose beats have not all
   returned ``read timeout`` cycles after its last burst is the step error
   RD_TIMEOUT.

Row
   A row holds one read Vref per lane and sweeps the coarse delays d_0 to
   d_last in ascending order, with every pin of a lane at the same code.
   A lone failing point is a position j, with 0 < j < last, where a pin
   passed at j-1 and j+1 and failed at j. After the last point of the
   row, each position that has a lone failing point on any pin is
   measured once more, in ascending order. For each pin with a lone
   failing point there, the new result replaces the old. A pass bridges
   the two runs. A second failure leaves them split.

   Each pin's widest run is the longest run of consecutive passing points
   (the lowest one on a tie), and its run count is the number of runs. The
   row's score for a lane is the smallest widest-run length among its nine
   pins.

Search order
   #. Coarse pass: rows v_0 to v_last, all lanes at the same Vref. Each
      lane keeps the row with the highest score, the earlier one on a tie.
   #. Fine Vref pass, when the Vref step is above 1: rows at each lane's
      best coarse Vref plus k, for k from -(step-1) to step-1 without 0,
      ascending. A lane for which the value falls outside 0 to 127 is
      measured at its best Vref so far and its result ignored. A fine row
      replaces a lane's best row only when its score is strictly higher.
   #. A lane whose best score is 0 fails the step (NO_WINDOW, with the
      lane's lowest pin that has no passing point in the lane's best row,
      which is the first row when every row scored 0).
   #. Fine delay pass, every lane at its best Vref, over the best row's
      widest run [L, R] of each pin. A left scan, when L > 0, measures
      codes d_L - step + k for k from 1 to step-1. Then a right scan, when
      R < last, measures d_R + k for k from 1 to step-1. Every pin scans
      at once. A pin without a scan holds code d_L and its results are
      ignored. With a delay step of 1 there is no fine delay pass.

Edges, center and margin
   * Left edge: d_0 when L = 0. Otherwise d_L - step + 1 + f, where f is
     the largest k at which the left scan failed, or 0.
   * Right edge: d_last when R = last. Otherwise d_R + g - 1, where g is
     the smallest k at which the right scan failed, or step.
   * With per-bit deskew the pin's new code is floor((left + right) / 2).
     With per-lane deskew the lane's window is the largest left edge to
     the smallest right edge of its pins, its code is the floor of their
     mean, and every pin of the lane gets it. An empty lane window fails
     the step (NO_WINDOW, the lane's pin 0).
   * With per-lane deskew the fine delay pass drives one code per lane. The
     left scan runs below the largest d_L of the lane's pins and the right
     scan above the smallest d_R, so the scans find the edges of the lane
     window. A lane without a left or right scan holds its largest d_L
     during it. A lane whose largest d_L is above its smallest d_R has no
     window (NO_WINDOW, the lane's pin 0). Every pin of the lane gets the
     lane window's margins.
   * A pin's left margin is code minus left edge, its right margin is
     right edge minus code, each saturated to 0 to 127. Its margin is the
     smaller of the two.
   * The two-region flag of a pin is set when the best row's run count for
     that pin is 2 or more.

Commit
   When every pin of every lane in the mask has a margin of at least the
   profile's minimum, the codes, the per-lane read Vref, the windows and
   the two-region flags of the rank and lanes are written into the live
   set in one cycle. Otherwise nothing is written and the step fails with
   NO_WINDOW and the lowest failing pin. The next rank follows, and after
   the last rank the exit sub-sequence.

Example
   An eye that passes from code 10 to 50, measured with delay start 0,
   step 4 and count 16, with an intermittent failure at 28: the coarse
   point 28 is measured again and passes, the left scan finds the edge at
   10 and the right scan at 50, so the code is 30 and the margin 20.

Timing of trial codes
   A trial code reaches the code ports 3 cycles after the search unit
   sets it. With per-lane deskew, the trial code of a lane is that of its
   pin 0. Trial codes are driven only while the block holds the bus.
   When the step ends, passes, fails or is aborted, the ports show the live
   codes again.

Patterns
--------

Write and expected data are produced per lane. Both streams restart at
every measurement point, so every point sees the same data.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Pattern
     - Bit at UI u of pin p (p = 0 to 8 within the lane)
   * - RDC
     - RDC pattern bit u, XOR RDC invert mask bit p. DBI and data mask
       do not apply.
   * - PRBS
     - a Fibonacci LFSR per lane, x^n + x^m + 1 with (n, m) = (7, 6),
       (15, 14), (23, 18) or (31, 28). The state s[n-1:0] starts as the
       lane's seed masked to n bits, or 1 if that is 0. Each step outputs
       s[n-1] and shifts in s[n-1] XOR s[m-1] at bit 0. A beat takes 144
       consecutive outputs, output k going to bit k = u * 9 + p.
   * - walking one
     - 1 when u = (b + p) mod 16, where b counts the beats since the point
       started. Walking zero is the inverse.
   * - fixed
     - fixed pattern bit u, XOR fixed invert mask bit p
   * - address
     - CA training, not built yet

DMI mode (every pattern but RDC):

* 0: DMI carries its own pattern bit.
* 1, data bus inversion: when more than four of DQ0 to DQ7 in a UI are 1,
  those eight bits are inverted and DMI is 1, else DMI is 0.
* 2, data mask: DMI carries the data-mask pattern bit u (1 masks the UI).
  A masked UI is not compared on any pin, and DMI is never compared.
* 3 acts as 0.

The expected stream of a lane advances on each of the lane's read beats,
so the compare stays aligned with each lane's own return.

Error counters
   Each pin counts its failing bursts over every compared beat, including
   the beats of lanes outside the lane mask in an addressed channel,
   saturating at 65535. The counters do not separate ranks. START and
   RESUME clear the counters, and also forget any training read that never
   returned.

Live codes and updates
----------------------

Once training has released the bus and traffic runs, a live code changes
only in a granted window: the grant of a PHY update, or a controller
update the block acknowledged. In it a code moves by at most one fine
step, and every code of the window changes in the same cycle. The only
other changes are a commit while the block holds the bus and a set-point
switch.

Pending steps
   Tracking keeps one pending step per read and write code (up, down or
   none). A new step for a code replaces its pending one. In-band and
   oscillator tracking, which produce the steps, are not built yet.

Batching
   A PHY update is requested once the oldest pending step has waited the
   batching age. It is not requested while a training sequence runs or a
   low-power request is acknowledged. When the window bound of the
   programmed type is below 4 cycles, no request is raised and CFG_ERROR
   is set instead.

Grant
   In the grant cycle every pending step is applied and cleared. A step
   that arrives in the grant cycle stays pending for the next window. A
   step is dropped when the code would leave 0 to 1023, or leave its pin's
   last measured window less the guard band. A dropped read step asks for
   a re-measure, a dropped write step sets RETRAIN. The new codes show at
   the ports while ``o_phyupd_req`` is still high, and the request drops
   no later than 4 cycles after the grant. No new request is raised until
   ``i_phyupd_ack`` has dropped, while ``o_ctrlupd_ack`` is high, or
   before ``i_ctrlupd_req`` has dropped after an acknowledge.

Controller update
   A controller update for the live FSP is acknowledged when training does
   not hold a granted bus, no PHY-update window is open and no low-power
   request is acknowledged. It is acknowledged even while ``o_phyupd_req``
   is waiting for its own acknowledge, because a DFI controller does not
   acknowledge a PHY update while its own request is up. The pending steps
   are applied in its grant cycle, and the acknowledge stays high for
   exactly two cycles, so the new codes show while it is high.
   ``o_phyupd_req`` stays up. The window it later opens applies whatever is
   pending then, possibly nothing.

Set-point switch
   A controller update naming another FSP is a switch. When training holds
   a granted bus, the block first aborts the sequence with the cause
   ABORT_FSP: it stops issuing, drains in-flight reads, returns the code
   ports to the live codes, runs the step's exit sub-sequence with the old
   codes and the old DRAM write Vref, and releases the bus (its request
   and then the grant have dropped). Only then does
   it raise ``o_ctrlupd_ack``. When the block's bus request is still
   waiting for its grant, the switch is acknowledged at once, and the
   sequence is aborted with ABORT_FSP without issuing a frame. In the grant
   cycle the pending steps are discarded and the target becomes the live
   FSP. The set-point store is not built yet, so every FSP is untrained:
   the live codes stay, FSP_UNTRAINED is set, and the acknowledge drops two
   cycles after it rose.

Low power
---------

A low-power request is acknowledged when no training sequence or
sub-sequence runs, no PHY update is requested or open, and no controller
update or switch is in progress. No PHY-update request is raised in the
cycle a low-power request is accepted. After a core reset, no low-power
request is acknowledged until ``i_lp_req`` has been seen low. While it is acknowledged the block raises
no PHY-update request and does not borrow the bus (a START is ignored). The
retention save for a request at or above the collapse threshold is not
built yet, so such a request is acknowledged the same way without a save.

Aborts and errors
-----------------

An abort comes from CTRL.ABORT or from a set-point switch. A step error
comes from the step itself. Either ends the sequence the same way: the
running search step stops issuing, in-flight reads drain (at most
``read timeout`` cycles), the trial codes are dropped so the ports show
the last committed set, the step's exit sub-sequence runs, and the bus is
released. An abort during a CMD, MRR or WAIT entry lets the current frame
finish and runs no exit sub-sequence. An abort while an exit sub-sequence
runs lets it finish. An abort when nothing runs is ignored.

After an abort, STATUS.aborted is set. RESUME restarts the sequence at
the entry after the last search entry that passed (its exit sub-sequence
included), or at the start entry when none has passed, keeping the
passed-step record. The entries that prepare the aborted step (a
training-mode entry, for example) therefore run again before it. A search
step error found once the step has started (PROFILE, NO_WINDOW,
RD_TIMEOUT, STRAY_READ) runs the exit sub-sequence. An error found before
the step starts (ILLEGAL, DEP_UNMET, UNSUPPORTED) does not. SEQ_ERROR is
set after every abort and step error, and ERR_INFO holds the cause, the
entry (the search entry, also when its exit sub-sequence was running) and
the pin.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Meaning
   * - 0
     - NONE
     -
   * - 1
     - RD_TIMEOUT
     - a point's read beats did not all return in time
   * - 2
     - MRR_TIMEOUT
     - an MRR value did not return in time
   * - 3
     - ILLEGAL
     - an illegal kind, operand source or position
   * - 4
     - DEP_UNMET
     - a search step's dependency had not passed
   * - 5
     - NO_WINDOW
     - a pin or lane had no window of the minimum margin
   * - 6
     - PROFILE
     - the search profile is out of range
   * - 7
     - ABORT_FW
     - firmware abort
   * - 8
     - ABORT_FSP
     - abort by a set-point switch
   * - 9
     - UNSUPPORTED
     - the step kind is not built in this release
   * - 10
     - STRAY_READ
     - a read beat arrived with no training read outstanding while the
       block held the bus

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - controller update while ``o_phyupd_req`` waits
     - the controller update is acknowledged and applies the pending steps.
       The PHY-update request stays up, and its window applies what is
       pending then.
   * - controller update while a PHY-update window is open
     - it waits until ``i_phyupd_ack`` drops
   * - controller update for the live FSP while training holds a granted
       bus
     - it waits until the sequence has released the bus
   * - controller update while the block's bus request waits for its
       grant
     - acknowledged. No frame is issued while the acknowledge is high.
   * - set-point switch while training holds a granted bus
     - the training is aborted (ABORT_FSP), the exit sub-sequence runs with
       the old codes, the bus is released, then the switch is acknowledged
   * - set-point switch while the bus request waits for its grant
     - acknowledged at once, the sequence is aborted (ABORT_FSP) and drops
       its request when the grant arrives, without a frame
   * - low-power request during training, a switch or a PHY update
     - it waits until all have ended
   * - START during a low-power acknowledge
     - ignored
   * - START, RESUME while a sequence runs
     - ignored
   * - two steps for one code before a window
     - the later one replaces the earlier one
   * - APB write to a locked register or the table
     - PSLVERR, no effect, everything else unaffected
   * - APB access to the table while a sequence runs
     - PSLVERR, no effect
   * - APB write to a configuration register while a sequence runs
     - written at once, used from the end of the sequence
   * - ABORT and a step error in the same sequence
     - the first one decides the cause, the sequence ends once

Not built in this release
-------------------------

Write-eye, CA training, WCK leveling, gate and read-latency steps, the
SAVE step, the set-point store with its retention copy, in-band and
oscillator tracking, and the collapse save. Their ports are held at their
inactive values and their step kinds stop a sequence with UNSUPPORTED.

The following rules bind those parts when they are built. They are stated
here because they change what is seen at the ports.

* The retention flag is cleared before the first retention row is
  written, set after the last, and cleared when a low-power request ends
  without a core reset. A core reset that ends with the flag set restores
  configuration, lock and live state bit-exact before the controller port
  and the APB port accept anything. Until then every APB access completes
  with PSLVERR and has no effect.
* A switch writes the live set back to the old set point only when the
  live set was loaded from it, or trained and saved into it, since the
  last core reset, and no sequence has changed it since without reaching
  SAVE.
* A sequence that has committed and then aborts or fails reloads the live
  set point's stored rows before its exit sub-sequence runs, when they are
  valid.
* An oscillator baseline moves only when the step it owes has been
  applied to every code of the channel. Steps discarded by a switch stay
  owed.
* Edge bits of reads are ignored while the block holds the command bus.
