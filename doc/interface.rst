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
     - every unit, the register file, the pending steps, the trial
       override, the handshakes and every state machine
   * - APB
     - ``i_pclk``, up to 200 MHz, may stop
     - ``i_presetn``
     - the APB half of the register bridge
   * - always-on
     - ``i_clk``
     - ``i_aon_rst_n``
     - the valid bit of each set point, the live FSP and the retention
       flag of the set-point store
   * - live
     - ``i_clk``
     - a power-on reset (``i_rst_n`` and ``i_aon_rst_n`` both low), or
       ``i_rst_n`` while the retention flag is set
     - every code port register, the live codes, their read and write
       windows and two-region flags, the read Vref, the DRAM write Vref,
       the gate, read-latency, WCK and CA codes, the oscillator baselines,
       the two flags of the live set (see Set points and retention), and
       the bus and switch acknowledge kept through a core reset

All resets are synchronous and active low. Each reset input must be held
low for at least 4 cycles of ``i_clk`` and 4 cycles of ``i_pclk`` (while
``i_pclk`` runs). The first APB reset after power-up must see 4 running
cycles of ``i_pclk`` that end before ``i_rst_n`` rises. Until then the
APB half of the bridge is undefined. The block is in reset from the first cycle in which
``i_rst_n`` is low, and it leaves reset 2 cycles after ``i_rst_n`` rises.

The live domain keeps its state in every cycle in which ``i_rst_n`` is
low, so a core reset alone changes no code. Its flops are not on the
always-on supply. A power-up of the core supply must therefore come with
``i_aon_rst_n`` low, or follow a collapse save, whose retention flag
makes the core reset reset them (see Restore).

Core reset alone
   Every register and state machine of the core domain returns to its
   reset value, including the table-window staging register, the
   configuration and LOCK. The pending steps, the tracking filters,
   counts, debts and holds, and every step in flight are forgotten. The
   live state is kept, and the code ports keep their values through the
   reset and after it. The only code changes that follow are those of a
   kept bus (see below), while the block holds it. The sequence table
   keeps its contents, because it is an SRAM on the retention supply. An
   APB access that starts while the APB side sees the core in reset
   completes with PSLVERR, reads 0 and has no effect. An access in flight
   when the core reset starts completes normally if the core had already
   carried it out, and otherwise with PSLVERR and no effect. A table entry
   is never partly written. A core reset is not an abort. It runs no exit
   sub-sequence.

Bus kept through a core reset
   When ``o_trn_req`` is high in the first cycle of a core reset, it
   stays high through the reset and after it, and no frame is issued.
   The code ports hold the trial codes of a cut search step until the
   block leaves reset, and show the live codes from the cycle after. Once
   the block is out of reset and ``i_trn_gnt`` is high, the live set
   point's rows are reloaded as under Reload when the cut run made a
   training commit (a re-measure commit does not count) since
   ``o_trn_req`` last rose. Read beats of the cut run can still come back,
   so the block keeps the bus for the read timeout T (SEQ_CFG, 1,024
   cycles after the reset). ``o_trn_req`` falls no earlier than T + 2
   cycles after the first cycle out of reset, and no later than the later
   of that cycle and R + 6 cycles after the first cycle out of reset with
   ``i_trn_gnt`` high, where R = 16 * ``NUM_RANKS`` is the number of live
   rows (later when the set-point store is still busy with a switch).
   Until the release cycle that follows, STATUS.busy is high, STATUS
   bit 1 (bus held) is high while the kept bus is granted, START, RESUME
   and a retrain are ignored, a sub-sequence request waits, no PHY update
   is requested and no low-power request is acknowledged. A
   controller update is not acknowledged while the kept bus is granted,
   and is acknowledged while the kept request still waits for its grant,
   as for a sequence. Likewise, in every cycle in which ``i_trn_gnt`` is
   high and ``o_trn_req`` is low, as after a reset that cut a release,
   STATUS.busy is high, START, RESUME and a retrain are ignored, a
   sub-sequence request waits and a controller update is not acknowledged.

   The exit sub-sequence of a cut search step does not run, nor the rest
   of a cut re-measure sub-sequence, so the DRAM is left in the mode the
   run had put it in (a training mode, the RDC pattern or a trial DRAM
   write Vref). STATUS and ERR_INFO are reset with the core, so the block
   does not tell which run was cut. Firmware that resets the core while a
   run may be in progress must bring the DRAM back itself, for example
   with a sequence of the exit entries of its table.

Switch kept through a core reset
   When a core reset begins while the acknowledge of a set-point switch
   is high, in any cycle but its last, ``o_ctrlupd_ack`` stays high
   through the reset. Out of reset, the block takes the controller's
   request, which is still up, as a new controller update, and the
   acknowledge stays high until that update drops it. When the cut swap
   had not yet made the target live, the switch runs again from its
   start. When no kept bus is granted as the block leaves reset, it
   starts at once and its acknowledge drops within 200 cycles of the end
   of the reset. A kept bus that is granted then holds it off until
   ``o_trn_req`` falls, and the 200 cycles count from that cycle. Its write-back follows the
   rules of a switch, so it is left out when the reset cut the load of
   rows (see Live set stored). A reset that begins after the cycle in
   which the last loaded row shows finds the swap complete, with the
   target live and the stored flag set, and the new update is one for the
   live FSP. A core reset in the last cycle of the acknowledge lets it
   drop on time. Until the acknowledge has been taken over, START, RESUME
   and a retrain are ignored and a sub-sequence request waits.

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
with the timing given under Measurement points, and are low otherwise.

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
     - edge-sampler bits of the beat, per pin, used by in-band tracking
   * - ``i_preamble[l]``
     - in
     - preamble detect of the beat, used by gate training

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
sequence table. The reset values are taken at a reset of the live domain
(see Clocks and resets). A core reset alone keeps every code.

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
     - [0] busy, [1] bus held, [2] aborted, [3] lock, [10:4] current entry
       (the entry whose frame, wait or step runs, also while the next entry
       is staged during a CMD's wait), [21:16] passed steps, [25:24] live FSP, [31:28] FSP valid bits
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
   * - 0x04C
     - NUDGE_CFG
     - RW, locked
     - [23:0] periodic re-measure interval in core cycles, 0 is off [0],
       [27:24] nudge distance in fine steps [1]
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
     - [9:0] gate offset [0], [18:16] fine passes [5]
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
     - [7:0] last mode-register read value of any destination, count
       bytes (destinations 1 and 2) included, [8] a value has been
       captured since reset
   * - 0x124
     - FSP_STATUS
     - RO
     - [1:0] live FSP, [7:4] FSP valid bits, [8] retention flag, [9] live
       set stored (see Set points and retention)
   * - 0x128
     - HOLD_INFO
     - RO
     - [2:0] lane and [8] rank of the last hold event, [23:16] hold
       events since the last core reset, saturating at 255 [all 0] (see
       Nudge)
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
     - a write step would leave its window, the oscillator passed the
       retrain threshold, or a read code became held (see Drift tracking)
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
       6 walking zero, 7 fixed, 8 address. 9 to 15 are unused. Read by
       search steps only (see Pattern field).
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
     - the CA frame. For a search step, the frame of its read bursts, or
       of its leveling frames.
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
     - sets when the write data of a write frame leaves, or the raw
       capture request of a frame (see Measurement points)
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
     - writes the live state of the live set point into its rows and marks
       it valid (see Set points), then the next entry runs. Rank and lane
       masks are ignored.
   * - 5
     - CA_TRAIN
     - CA training search step
   * - 6
     - WCK_LVL
     - WCK leveling search step
   * - 7
     - GATE
     - gate training search step
   * - 8
     - RD_LAT
     - read-latency search step
   * - 9
     - RD_EYE
     - read-eye search step, see Read-eye search
   * - 10
     - WR_EYE
     - write-eye search step, see Write-eye search
   * - 11 to 15
     -
     - step error ILLEGAL

Frames
   A frame of channel c for rank r drives ``o_trn_valid[c]`` for one cycle
   with ``o_trn_ca[c]`` and ``o_trn_cs[c][r]`` equal to the CS field. The
   CS bits of other ranks are 0. All addressed channels receive their
   frames in the same cycle. After a frame of a CMD or MRR entry, the next
   frame of the same entry or of the next entry leaves no earlier than
   ``wait + 1`` cycles later. A CMD or MRR entry without an operand that
   directly follows another CMD or MRR entry is decoded while the wait
   before it runs, so its first frame normally leaves at that minimum. The
   exact spacing beyond the minimum is not specified. The frames of a
   search step follow Measurement points.

Operand deposit
   When the operand source is not 0, the operand of channel c and rank r
   is zero-extended to 28 bits and its bits are placed, lowest bit first,
   into the frame positions where the deposit mask is 1, from mask bit 0
   upward. Frame bits where the mask is 0 are sent unchanged. Example:
   mask 0x0000F0C and operand 0x2D (101101) give frame bits 2, 3, 8, 9,
   10, 11 the values 1, 0, 1, 1, 0, 1.

Mode-register reads
   The DRAM answers every MRR frame with one read beat on each lane of
   the addressed channels, and each lane returns its beats in command
   order at its own latency. The value is taken from the lowest lane set
   in the lane mask (lane L): bit n of the value is UI 0 of DQ n of lane
   L. It is the beat of lane L that answers this frame, so the beats lane
   L still owes to earlier MRR frames of the block are passed over first.
   The beats on the other lanes are counted but not captured. One value
   is captured per rank, in rank order, and the values are delivered in
   frame order.

   The block sends the next frame without waiting for the value of an
   MRR. Before a search step, a SAVE entry or an END, and before it
   releases the bus, it waits until every value is in and every lane has
   returned the beats it owes. A value that has not arrived ``read
   timeout`` cycles after its frame is the step error MRR_TIMEOUT, and
   ERR_INFO names the entry of that frame. Frames of the same entry and
   of later CMD and MRR entries can have left by then. Their values are
   dropped and no further frame follows. A beat still owed ``read
   timeout`` cycles after the last MRR frame is no longer expected.
   Beats are matched by their count on each lane, so a frame that the
   DRAM never answers, while it answers later ones, shifts the values
   after it on that lane by one until a value is late.

   The value carries its lane L and rank. A value with destination 1 or 2
   is an oscillator count byte for tracking (see Oscillator tracking): L
   even is the DQI oscillator of channel L/2, L odd its DQO oscillator.

Measurement points
   A search step runs once per rank in its rank mask, in ascending rank
   order. For each rank its search unit asks for points one at a time.
   After the settle time of the entry's profile, the block sends the
   point's frames to every addressed channel with the rank's CS bits, one
   frame per cycle, and nothing else is sent until the point's result is
   in. The frames of one point are:

   .. list-table::
      :header-rows: 1
      :widths: 22 78

      * - Kind
        - Frames of one point
      * - RD_EYE, GATE, RD_LAT
        - ``bursts`` read frames (the entry's frame), back to back
      * - WR_EYE
        - ``bursts`` write frames (the entry's aux field), back to back,
          then ``bursts`` read frames (the entry's frame), back to back
      * - CA_TRAIN
        - ``bursts`` frames, back to back, whose bits are the next frames
          of the address pattern (see Patterns) of each channel
      * - WCK_LVL
        - ``bursts`` frames (the entry's frame), back to back

   A ``bursts`` field of 0 counts as 1. No operand is deposited into the
   frames of a point.

   * Write data: for each write frame, ``o_wr_en[l]`` and ``o_wr_data[l]``
     of both lanes of every addressed channel carry one burst for exactly
     one cycle, ``data latency + 1`` cycles after the frame's
     ``o_trn_valid``. The first read frame of a write-eye point leaves no
     earlier than ``wait + 1`` cycles after the point's last ``o_wr_en``.
   * Raw capture: for each CA-training or leveling frame, ``o_raw_req[l]``
     of both lanes of every addressed channel is high for exactly one
     cycle, ``data latency`` cycles after the frame's ``o_trn_valid`` (in
     the same cycle when the data latency is 0). The PHY answers each
     request with one beat flagged by ``i_rd_capture``.
   * A point fails with RD_TIMEOUT when its beats have not all returned
     ``read timeout`` cycles after its last read frame, or after its last
     raw request for CA training and leveling.
   * Write data and raw requests of frames already sent are still sent
     after a step error or an abort. The drain waits for them, then for
     the beats, at most ``read timeout`` cycles after the last request.

Vref-set run
   A write-eye step measures each DRAM write Vref row after setting it in
   the DRAM. Each time its search moves to a new row, the block runs the
   entries from the profile's Vref-set entry up to the next END while it
   keeps the bus, with the row's trial write Vref of each lane as operand
   sources 3 and 4. Every CMD and MRR entry of the run is sent once, to
   the rank of the running step, whatever its rank mask. Only END, CMD,
   MRR and WAIT are legal in the run. An illegal entry, an MRR timeout or
   an abort during the run stops the write-eye step after the current
   entry, as a step error or abort found in the step would, and ERR_INFO
   names the write-eye entry.

Sequence control
~~~~~~~~~~~~~~~~

START
   Accepted only when no sequence or sub-sequence runs and no low-power
   request is being accepted or acknowledged (see Low power). Otherwise it
   is ignored. A START during a switch's acknowledge is accepted and
   aborted with ABORT_FSP without a frame. The sequence starts at
   SEQ_CFG's start entry, with the passed-step record, the aborted flag
   and the error fields cleared, and the error counters of every pin
   cleared.

Bus borrowing
   The block raises ``o_trn_req`` at START and issues its first frame
   once ``i_trn_gnt`` is high. It keeps the request until the sequence has
   ended, including the exit sub-sequence of an aborted or failed step.
   The block never drops ``o_trn_req`` before its grant, also not in a
   core reset (see Bus kept through a core reset). A sequence
   aborted while its request waits drops the request in the cycle after
   ``i_trn_gnt`` rises, without issuing a frame. A request that has not
   been granted does not hold the bus, so controller updates are still
   acknowledged while it waits, and no frame is issued while
   ``o_ctrlupd_ack`` is high. The first cycle in which ``i_trn_gnt`` is
   low after ``o_trn_req`` has fallen is the release cycle of the run, and
   STATUS.busy is low from the next cycle. The controller may keep
   ``i_trn_gnt`` high for some cycles after ``o_trn_req`` falls. A
   controller update that waits for the run is acknowledged no earlier
   than the cycle after its release cycle.

Take cycle
   START, RESUME, a retrain and a sub-sequence request each reach the
   sequencer in one cycle, their take cycle. When the sequencer is idle
   and takes the request in cycle t, it leaves idle at the end of cycle t
   and raises ``o_trn_req`` in cycle t + 2, unless the run is a retrain
   that saves first (see Retrain). ``o_clk_en`` bit 0 is high in the take
   cycle of START, RESUME and a retrain, and in every cycle in which a
   sub-sequence request is up while no sequence runs.

   A CTRL write has its take cycle in the cycle that begins with the
   sixth ``i_clk`` rising edge after the ``i_pclk`` rising edge at which
   the bridge takes the access. When the bridge is idle, that is the edge
   that ends the setup phase (PSEL high, PENABLE low). The bridge is idle
   again from the fourth ``i_pclk`` rising edge after the third ``i_clk``
   rising edge that follows the rise of the previous access's PREADY, and
   an access that starts earlier is taken at that edge. PREADY of the
   write rises at the third ``i_pclk`` rising edge after the take cycle
   has begun, so START and RESUME act before the write completes.

   The request and its acknowledge each cross a two-stage synchronizer.
   The counts above hold whenever the edges of the two clocks do not
   coincide, and a testbench with a fixed clock relation therefore sees
   one fixed take cycle for a given setup edge. In silicon an edge that
   falls within the setup window of the other clock can be missed, and
   each count can then be one edge longer (the take cycle begins at the
   seventh edge). A testbench finds the take cycle from the ports as the
   cycle two before ``o_trn_req`` rises.

Entries run strictly in table order. A sequence that runs past entry 127
without an END stops with the step error ILLEGAL.

Retrain
   A retrain asked for by oscillator tracking (see Oscillator tracking)
   starts a sequence at SUBSEQ's retrain entry. It is accepted like START
   and ignored when START would be, and it clears the passed-step record,
   the aborted flag and the error fields. When
   the live set point is valid, the live state is first saved into it as
   by SAVE, before the bus is requested, so a retrain that fails or is
   aborted reloads the codes it started from. With the set-point store
   idle, ``o_trn_req`` then rises in cycle t + 38 of the retrain's take
   cycle t with two ranks and in cycle t + 22 with one, instead of
   t + 2. RESUME after an aborted
   retrain runs the whole retrain again from its first entry, with the
   save and with the passed-step record cleared. A retrain ends with
   SEQ_DONE or SEQ_ERROR like a sequence.

Exit sub-sequences
   A search step names the first entry of its exit sub-sequence. It runs
   after the last rank of the step has passed, after a step failure and
   after an abort, before the bus is released. It puts the DRAM back in
   normal operation. Only END, CMD, MRR and WAIT are legal in it. Any
   other kind ends it at once with the step error ILLEGAL. When the exit
   sub-sequence of a step that passed reaches its END, the step's kind is
   set in the passed-step record (STATUS bits 21:16, bit n for kind
   5 + n) and the entry after the search entry runs, unless an abort came
   after the pass (see Aborts and errors).

Reload
   When a search step fails or is aborted, after its reads have drained
   and before its exit sub-sequence, the live set point's rows are loaded
   back into the live set when they are valid and the live set was changed
   by a commit since it was last loaded or saved. Otherwise the live set
   is kept. The exit sub-sequence then runs with the reloaded codes and
   DRAM write Vref.

Requested sub-sequences
   Oscillator tracking asks for the oscillator start, oscillator read and
   re-measure sub-sequences at SUBSEQ's entries. A request is served when
   no sequence runs, START would be accepted and no START, RESUME or
   retrain arrives in the same cycle, otherwise it waits. The request
   stays up until it is served, so a request that waited behind a run is
   taken in the cycle after that run's release cycle. The sub-sequence
   borrows the bus like a sequence, leaves the passed-step record, the
   resume point and STATUS.aborted alone, and never raises SEQ_DONE. A
   step error or abort in it raises SEQ_ERROR and goes to ERR_INFO. Only END, CMD,
   MRR and WAIT are legal in it, and in the re-measure sub-sequence also
   RD_EYE. A read-eye entry there runs as a re-measure (see Re-measure)
   with no dependency check, no exit sub-sequence and no reload, and the
   next entry follows its last rank. Any other kind ends the sub-sequence
   at once with the step error ILLEGAL.

Requests that arrive together
   In one take cycle, START is taken before RESUME, RESUME before a
   retrain and a retrain before a sub-sequence request. RESUME while
   STATUS.aborted is clear is not taken and holds nothing back. A
   retrain is offered to the sequencer in its take cycle only, while a
   sub-sequence request stays up until it is served.

   Let t be the take cycle that a retrain or a sub-sequence request would
   have with nothing holding it back (see Request timing), and s the take
   cycle of START or RESUME. The outcomes are:

   .. list-table::
      :header-rows: 1
      :widths: 14 43 43

      * - s
        - retrain
        - sub-sequence request
      * - t - 2 or earlier
        - START or RESUME runs. The retrain is asked for only after the
          run, in the second cycle after its release cycle, or later
          behind a re-measure or round sub-sequence due then.
        - START or RESUME runs. The request is not made while the run
          lasts and follows the rules of its source once the run has
          ended (a re-measure is asked for in the second cycle after the
          release cycle, unless a read commit of the run has forgotten
          it).
      * - t - 1 or t
        - START or RESUME runs, and the retrain is forgotten.
        - START or RESUME runs. The request stays up and is taken in the
          cycle after the run's release cycle.
      * - t + 1 or later
        - the retrain runs, and START or RESUME is ignored
        - the sub-sequence runs, and START or RESUME is ignored

   RETRAIN is set by the retrain event, before cycle t, whatever becomes
   of the retrain, and a forgotten retrain comes back only with a new
   event. STATUS.busy is high from the cycle after the take cycle of the
   run that was taken. A test tells the runs apart by their first frame, which comes
   from the entry the run started at (SEQ_CFG's start entry, the resume
   point, SUBSEQ's retrain entry or the sub-sequence's entry), so these
   entries should carry different frames. A sequence and a retrain end
   with SEQ_DONE or SEQ_ERROR and a sub-sequence with neither. A request
   that waited raises ``o_trn_req`` again after the first run's release
   cycle, with the timing of its take cycle.

Stopping the re-measure sub-sequence
   The re-measure sub-sequence puts the DRAM in read training mode and
   has no exit sub-sequence, so a failed re-measure or an abort does not
   end it at once. The re-measure stops as a search step would, then the
   entries after it run up to the END of the sub-sequence, every read-eye
   entry among them passed over, and only that END releases the bus. An
   abort during a CMD, MRR or WAIT entry of the sub-sequence lets the
   entry finish, and the sub-sequence goes on in the same way. The failure
   or abort is recorded as usual. A step error found in the entries that run
   after it (ILLEGAL or MRR_TIMEOUT) ends the sub-sequence at once. A
   switch that aborts the sub-sequence is therefore acknowledged after
   these entries have run. Its END also waits for the walk of the nudge
   debts (see Nudge), with the sequencer asleep, also after a failure or
   an abort. The END is taken in the first cycle in which no walk is in
   progress and every retrain event of the walks is raised, and
   ``o_trn_req`` drops two cycles later. Only this END waits for the
   walk, and a step error that ends the sub-sequence at once does not.

SAVE
   A SAVE entry waits until the live state is written, then the next
   entry runs. An abort during it takes effect once the save is complete.
   SAVE is illegal in every sub-sequence.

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
     - coarse delay step, which also sets the span of each fine edge scan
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
   * - fine passes
     - 0 to 5
     - read and write eye only: n gives 2^n fine delay passes

A profile whose last coarse delay passes 1023, whose last Vref row passes
127, or whose fields are outside these ranges stops the step with the
step error PROFILE before any point is measured.

Read-eye search
---------------

A read-eye step measures every pin of every lane in its lane mask in
parallel, for one rank at a time. Let d_j = delay start + j * delay step
(j from 0 to delay count - 1) and v_i = Vref start + i * Vref step. A
read-eye entry in the re-measure sub-sequence runs as a re-measure
instead (see Re-measure).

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
   #. Fine delay passes, every lane at its best Vref, over the best row's
      widest run [L, R] of each pin. Let P = 2^n be the number of passes
      (the profile's fine passes) and w = floor(step / 2). The pass runs P
      times in a row. In each, a left scan, when L > 0, measures the
      step + 2w codes from d_L - step - w + 1 up to d_L + w. Then a right
      scan, when R < last, measures the step + 2w codes from d_R - w up to
      d_R + step + w - 1. A span that would start below 0 is moved up to
      start at 0, and one that would end above 1023 is moved down to end
      at 1023, whole. Every pin scans at once. A pin without a scan holds
      code d_L and its results are ignored. With a delay step of 1 there
      is no fine delay pass. The error counters count the bursts of every
      pass.

   Each span reaches about half a coarse step beyond the coarse points on
   both sides of the edge. A coarse run that ends near the true edge by
   chance therefore does not shorten every pass, and a point on the edge
   that won its vote by chance is scanned again. A span can reach past
   the other end of a short run, so the left scan counts only codes at or
   below d_R and the right scan only codes at or above d_L.

Edges, center and margin
   Every edge comes from voted points, whether coarse, lone re-measured or
   fine. Each fine delay pass gives a left and a right edge per pin:

   * Left edge: d_0 when L = 0. Otherwise 1 plus the highest counted code
     at which the left scan failed, or the first code of the left span
     when no counted point of it failed.
   * Right edge: d_last when R = last. Otherwise the lowest counted code
     at which the right scan failed minus 1, or the last code of the right
     span when no counted point of it failed.
   * With a delay step of 1 the edges of every pass are d_L and d_R, or
     d_0 and d_last as above.
   * An edge can lie one code outside the code range. A failure at code 0
     can give the right edge -1, and a failure at 1023 the left edge 1024.
     These values enter the sums as they are, never wrapped to 10 bits.

   Let SL and SR be the sums of the left and of the right edges over the
   P passes (SL from 0 to 1024P, SR from -P to 1023P). Then:

   * The new code is floor((SL + SR + P - 1) / 2P). It is the mean of the
     two mean edges rounded to the nearest code, and an exact half is
     rounded down. The result runs from -1 to 1023.
   * The left margin is floor((P * code - SL) / P) and the right margin is
     floor((SR - P * code) / P), the distances from the code to the mean
     edges rounded down. A negative distance is therefore rounded away
     from the code (with P = 4, SL = 45 and SR = 46 give code 11 and a
     left margin of floor(-1 / 4) = -1). Each margin is saturated to 0 to
     127 when stored. A pin's margin is the smaller of the two.
   * The margins are taken from the code before it is stored in 10 bits. A
     code of -1 always has a left margin below 0, and so has a code of 1023
     whose left edges sum to 1024P, so neither is committed.
   * The two-region flag of a pin is set when the best row's run count for
     that pin is 2 or more.

   Without jitter every pass finds the same edges, so the code is
   floor((left + right) / 2) and the margins are the distances to the
   edges.

Lane edges without per-bit deskew
   The fine delay passes then drive one code per lane. The left span is
   placed as above from the largest d_L of the lane's pins, and the right
   span from the smallest d_R. The left scan counts only codes at or
   below that smallest d_R, and the right scan only codes at or above
   that largest d_L. A lane without a left or right scan holds
   its largest d_L during it. A lane whose largest d_L is above its
   smallest d_R has no window. It still runs the fine delay passes, and
   the step fails with NO_WINDOW (the lane's pin 0) at its commit.

   Every pin of the lane still gets its own left and right edge of each
   pass from its own results at the lane's points, as above, where L and
   R are the lane's. A pin's edge is d_0 or d_last only when the lane has
   no scan on that side. The
   innermost of several noisy edges lies inside their common true edge on
   average, so the passes that choose the lane's innermost pin are not
   the passes that measure its edge:

   * The first P/2 passes choose, per side, the pin whose edges of those
     passes have the largest left sum (left side) or the smallest right
     sum (right side), the lowest pin on a tie.
   * In each of the last P/2 passes the lane's left edge is the chosen
     left pin's left edge, and its right edge is the chosen right pin's
     right edge. SL and SR are twice the sums of these lane edges.
   * With P = 1 the one pass both chooses and measures, and SL and SR are
     its lane edges.

   The code follows from SL and SR as above, and every pin of the lane
   gets it. Where several pins share the innermost edge, the chosen pin's
   edge is measured without the inward pull of the choice. Where the pins'
   true edges differ by less than the jitter, the choice can fall on a pin
   whose edge lies outside the innermost one, by up to that difference, so
   fewer than 8 passes are not recommended without per-bit deskew.

   The margins must not reach past any pin's edge, because tracking steps
   can take the code up to the stored window (see Live codes and updates).
   They are therefore taken as above from WL and WR in place of SL and SR.
   With P above 1, let CL be the chosen left pin's sum of left edges over
   the choosing passes and CR the chosen right pin's sum of right edges.
   Then WL is the larger of SL and 2CL, and WR the smaller of SR and 2CR.
   With P = 1, WL = SL and WR = SR. The window is then never wider than the
   chosen pins' eyes over every pass, nor than any pin's eye over the
   choosing passes. Every pin of the lane gets the margins.

Commit
   When every pin of every lane in the mask has a margin of at least the
   profile's minimum, and neither margin below 0 before saturation, the
   codes, the per-lane read Vref, the windows and the two-region flags of
   the rank and lanes are written into the live set in one cycle.
   Otherwise nothing is written and the step fails with NO_WINDOW and the
   lowest failing pin. The next rank follows, and after the last rank the
   exit sub-sequence.

Example
   An eye that passes from code 10 to 50, measured with delay start 0,
   step 4, count 16 and four fine passes (n = 2), with an intermittent
   failure at 28: the coarse point 28 is measured again and passes. Each
   left scan measures 7 to 14 and finds the edge at 10, and each right
   scan measures 46 to 53 and finds 50, so the code is 30 and the margin
   20. With edge jitter the passes could instead find left edges 11, 12,
   11 and 11 (SL = 45) and right edges 49, 48, 49 and 49 (SR = 195). The
   code is then floor(243 / 8) = 30 and both margins are 18.

Timing of trial codes
   A trial code reaches the code ports 3 cycles after the search unit
   sets it. With per-lane deskew, the trial code of a lane is that of its
   pin 0. Trial codes are driven only while the block holds the bus.
   A step shows the live codes until it sets its first trial code, so the
   ports never show a code left by an earlier step. Between two points a
   pin keeps the code of the point just measured until the next point sets
   its code. When the step ends, passes, fails or is aborted, the ports
   show the live codes again.

Write-eye search
----------------

A write-eye step (kind 10) runs the read-eye search on the write side. The
write code of each pin takes the place of the read code, and the DRAM
write Vref of each lane takes the place of the read Vref. The profile
check, the point order, rows, lone failing points, the fine passes,
edges, centers, margins, two-region flags, the minimum-margin check, the
step errors and the per-lane form without per-bit deskew are those of the
read eye.

Measurement point
   A point sets a trial write code on each pin of the step's rank and lane
   mask, seen on ``o_wr_code`` with the timing of read trial codes. The
   point's write frames, write data and read frames are given under
   Measurement points. The read beats are compared and voted as in the
   read eye. The trial write Vref is not driven on a port and reaches the
   DRAM only through a Vref-set run.

Vref-set runs
   A Vref-set run (see Vref-set run) comes before the first point of every
   coarse and fine Vref row, and before the first point of the first fine
   delay pass when there is one. No point is measured during a run, and a
   run is never followed by another without a point between them. The trial
   write Vref of a lane in the run is the Vref at which the lane measures
   the points that follow:

   * the row's Vref, or the lane's best Vref so far when its fine row falls
     outside 0 to 127,
   * the lane's best Vref for the fine delay passes,
   * for a lane outside the lane mask, v_i in the coarse pass and v_last
     from then on.

Commit
   The write codes, the per-lane DRAM write Vref and the write windows of
   the rank and lanes are written into the live set in one cycle. They read
   back through RES_CODE, RES_WR_WIN and RES_LANE. The write eye's
   two-region flags are not kept, so RES_RD_WIN bit 24 always shows the
   read eye's flag. A failed or aborted write-eye step leaves the DRAM at
   a trial write Vref until its exit sub-sequence sets the Vref again
   (operand sources 1 and 2 give the committed value).

Re-measure
----------

A read-eye entry that runs in the re-measure sub-sequence is a
re-measure. It refreshes the stored read windows around the live read
codes without moving any code. Like a read-eye step it runs once per rank
of its rank mask and measures every pin of its lane mask in parallel.

Let c be a pin's live read code. The block keeps the distances from c to
the pin's left and right window edges with 8 bits, and RES_RD_WIN shows
them saturated to 127. Every applied tracking step moves c and both
distances by one (see Live codes and updates), so the stored edges stay
where they were measured while the eye drifts with the code. The
re-measure therefore scans around the written window moved by the steps
taken since. Let a and b be the left and right distances as last written
to the pin by a read commit, a re-measure commit or a set-point load, and
n the net number of steps applied to the pin's read code since then (a
step up counts +1, a step down -1). The live distances are a + n and
b - n, and the scans are placed around the edges c - a and c + b. The
block never needs to saturate n, because a written distance is at most
127 and a step toward an edge needs a live distance above the guard band.

H is the guard band of TRACK_CFG plus 3. Without per-bit deskew every pin
of a lane uses the values of the lane's pin 0, and the lane passes a point
only when all nine of its pins pass.

The profile's delay, Vref and fine passes fields are neither used nor
checked, so a re-measure never stops with PROFILE. The settle time and ``bursts`` apply
as in the read eye.

Scans
   Every lane stays at its live read Vref. The left scan measures 2H + 1
   points, point k (k from 0 to 2H) setting each pin to S_L + k, where
   S_L = c - a - H. Then the right scan measures 2H + 1 points at S_R + k,
   where S_R = c + b - H. A start below 0 is raised to 0 and a start above
   1023 - 2H is lowered to it, so a span is moved whole into the code
   range. A rank therefore takes 4H + 2 points (30 with the reset guard
   band of 4). Each scan takes c when it sets its first point, so a step
   applied in a PHY-update window during a scan moves only the scans that
   start after the step.

Trial codes
   A re-measure drives trial codes only during its scans. Each scan's
   trial codes start when its first point sets its code and end in the
   cycle after the result of its last point, with the timing of read
   trial codes. Before the first scan of a rank, between the two scans and
   after the last one, the ports show the live codes.

Edges
   * The left scan counts only points at or below c. The new left edge is
     1 plus the highest counted code that failed, or S_L when none failed.
   * The right scan counts only points at or above c. The new right edge
     is the lowest counted code that failed minus 1, or S_R + 2H when none
     failed.
   * A scan that finds no failure takes its outer span end as the edge.
     The true edge lies at or beyond it, so the stored window can only
     come out narrower than the eye.
   * A side whose innermost counted point fails (the last counted point of
     the left scan, the first counted point of the right scan) has lost
     its window. The edge has moved inward past the span or across the
     live code, and nothing measured says where it is.

Commit
   When no pin of the mask has lost a side, the new windows of the rank
   and lanes are written in one cycle: left distance c minus left edge,
   right distance right edge minus c, each saturated to 0 to 127. The
   codes, the read Vref and the two-region flags stay as they were, and no
   minimum margin applies. Otherwise nothing is written for the rank and
   the step fails with NO_WINDOW and the lowest pin that lost a side (the
   lane's pin 0 without per-bit deskew). The failure stops the re-measure
   sub-sequence (see Stopping the re-measure sub-sequence). A rank
   re-measured before it keeps its new windows.

Example
   A pin whose eye now passes from 100 to 200 has live code 150 and a guard
   band of 4, so H = 7. With written distances of 56 and no step since
   (edges 94 and 206) the left scan covers 87 to 101 and finds the edge at
   100, the right scan covers 199 to 213 and finds 200, and the new
   distances are 50 and 50. With written distances of 32 (edges 118 and
   182) neither scan fails, the edges are taken at 111 and 189, and the
   distances become 39 and 39. With written distances of 70 (edges 80 and
   220) the left scan covers 73 to 87 and fails throughout, and the step
   fails with NO_WINDOW.

   Drift moves the same eye to 120 to 220 after the window was written
   with code 150 and distances 50 and 50, and tracking steps the code up
   20 times to 170. RES_RD_WIN shows 70 and 30. The scans are placed
   around 170 - 50 = 120 and 170 + 50 = 220 (113 to 127 and 213 to 227),
   find the edges at 120 and 220, and write the distances 50 and 50.

CA training
-----------

A CA-training step (kind 5) trains the CA delay code of every addressed
channel, for one rank at a time. Channel c is addressed when lane 2c or
lane 2c+1 is in the lane mask. As in the read eye, d_j = delay start +
j * delay step for j from 0 to last = delay count - 1, and s is the delay
step. Only the delay fields, the minimum margin and the settle time of the
profile are used here. A delay step outside 1 to 63, a delay count outside
1 to 32 or a last coarse delay above 1023 stops the step with PROFILE
before any point is measured.

Measurement point
   A point sets a trial CA code on each addressed channel of the step's
   rank. Other channels and ranks keep their live codes. The frames and
   raw captures of the point are those given under Measurement points.
   The captured beats are compared with the address feedback (see
   Patterns) and voted per pin as in the read eye. A channel
   passes the point when every lane of the channel that is in the lane
   mask passes on all nine pins. DQ7 and DMI are not compared, so they
   always pass.

Search order
   #. Coarse pass: d_0 to d_last in ascending order, every addressed
      channel at the same code.
   #. Each channel's window [L, R] is its longest run of consecutive
      passing coarse points, the lowest one on a tie. A channel without a
      passing point fails the step with NO_WINDOW and pin 18c of the
      lowest such channel, before any fine point.
   #. Fine pass, when s is above 1: a left scan at d_L - s + k for k from
      1 to s-1, then a right scan at d_R + k for k from 1 to s-1, every
      channel at once. A channel with L = 0 holds d_L during the left scan,
      and a channel with R = last holds d_R during the right scan. Their
      results are ignored.

Edges, center and commit
   * Left edge: d_0 when L = 0, otherwise d_L - s + 1 + f, where f is the
     largest k at which the left scan failed, or 0.
   * Right edge: d_last when R = last, otherwise d_R + g - 1, where g is
     the smallest k at which the right scan failed, or s.
   * The channel's code is floor((left + right) / 2). Its left margin is
     code minus left edge and its right margin is right edge minus code.
   * When both margins of every addressed channel are at least the
     profile's minimum margin, the CA codes of the addressed channels of
     the rank are written into the live set in one cycle. Otherwise
     nothing is written and the step fails with NO_WINDOW and pin 18c of
     the lowest failing channel.

Example
   With delay start 0, step 8 and count 16, a channel that passes from
   code 21 to 90 has its widest run from 24 to 88. The left scan measures
   17 to 23 and fails last at 20, so the left edge is 21. The right scan
   measures 89 to 95 and fails first at 91, so the right edge is 90. The
   code is 55, with margins 34 and 35.

WCK leveling
------------

A WCK-leveling step (kind 6) trains the WCK-to-CK code of every lane in
the lane mask, for one rank at a time. The profile is used and checked as
in CA training, without the minimum margin.

Measurement point
   A point sets a trial WCK code on each lane of the mask for the step's
   rank, with frames and raw captures as given under Measurement points.
   The captured beats are compared with the entry's pattern as read beats
   are (see Patterns) and voted per pin. The level of a lane at
   the point is 1 when all nine pins of the lane pass. With the fixed
   pattern 0xFFFF, invert mask 0 and DMI mode 0 or 3, the level is 1 when
   the lane captured 1 on every pin.

Edge search
   #. Coarse pass: d_0 to d_last in ascending order, every lane at the same
      code.
   #. The coarse edge of a lane is the smallest j of at least 1 at which
      the level was 0 at d_(j-1) and 1 at d_j. A lane without one fails
      the step with NO_WINDOW and pin 9l of the lowest such lane l, before
      any fine point.
   #. Fine pass, when s is above 1: points at d_j - s + k for k from 1 to
      s-1, each lane at its own coarse edge d_j.
   #. The lane's edge is the first fine code at which its level was 1, or
      d_j when there is none. The resolution is therefore one fine step.

Commit
   The edges of all lanes in the mask are written as the WCK codes of the
   rank in one cycle.

Example
   With delay start 0, step 8 and count 32, a lane whose level is 1 from
   code 100 to 355 has its coarse edge at 104 (level 0 at 96). The fine
   points are 97 to 103, the first with level 1 is 100, so its WCK code is
   100.

Gate training
-------------

A gate step (kind 7) trains the read gate code of every lane in the lane
mask, for one rank at a time. Its points are reads, issued and returned
as in the read eye. The PHY returns a beat for every read whatever the
gate code. The read data is not used. The level of a lane at a point is
its voted preamble detect: 1 when more of the lane's beats had
``i_preamble`` high than low.

The profile is checked and the points are ordered as in WCK leveling,
with one difference: the coarse edge of a lane is the smallest j
(including 0) at which its level was 1. A lane whose coarse edge is d_0
holds d_0 during the fine pass, its results are ignored, and its edge is
d_0.

The committed gate code of a lane is its edge plus the profile's gate
offset (PROFILE word 3, bits 9:0). When that sum is above 1023 for a lane
of the mask, nothing is written and the step fails with NO_WINDOW and pin
9l of the lowest such lane. Otherwise the gate codes of all lanes in the
mask are written in one cycle.

Read-latency calibration
------------------------

A read-latency step (kind 8) finds the read latency of every lane in the
lane mask, for one rank at a time. The trial latency of a point is d_j
(or a fine code), driven on ``o_rd_lat``. A last coarse delay above 63
stops the step with PROFILE before any point is measured, so every trial
latency fits the 6-bit port. The points are reads compared with the
entry's pattern as in the read eye, and the level of a lane is 1 when all
nine pins of the lane pass.

The search is that of gate training: the edge of a lane is the first
latency, coarse then fine, at which every pin of the lane passes. The
edges of all lanes in the mask are written as the read latencies of the
rank in one cycle. A lane without a passing coarse point fails the step
with NO_WINDOW and pin 9l of the lowest such lane.

Common rules of these steps
   * Points are measured one at a time. Trial codes reach the code ports
     as described for the read eye, and the ports show the live codes
     again when the step ends.
   * A point whose beats have not all returned in time fails with
     RD_TIMEOUT, as given under Measurement points.
   * After the last rank has committed, the exit sub-sequence runs as for
     the read eye. A failed step writes nothing for the failing rank.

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
     - CA training only, see below.

DMI mode (every pattern but RDC):

* 0: DMI carries its own pattern bit.
* 1, data bus inversion: when more than four of DQ0 to DQ7 in a UI are 1,
  those eight bits are inverted and DMI is 1, else DMI is 0.
* 2, data mask: DMI carries the data-mask pattern bit u (1 masks the UI).
  A masked UI is not compared on any pin, and DMI is never compared.
* 3 acts as 0.

The expected stream of a lane advances on each of the lane's read beats,
so the compare stays aligned with each lane's own return. In a
CA-training or WCK-leveling step it advances on the lane's raw captures
instead, and read beats leave it unchanged.

Pattern field
   A CA-training step sends the address pattern whatever its pattern
   field, 9 to 15 included. Every other search step needs one of the data
   patterns 0 to 7. One whose pattern field is 8 (address) or 9 to 15
   stops the sequence, or the re-measure sub-sequence, with the step error
   ILLEGAL before anything is issued, and no exit sub-sequence runs. CMD,
   MRR, WAIT, SAVE and END entries ignore the field.

Address pattern
   The frame is 28 bits in four groups of seven, group g (g = 0 to 3)
   being bits 7g to 7g+6. In the frame of burst k of a point (k
   counts from 0 at the first burst of each point), bit 7g + n is 1 when
   n = (k + g) mod 7, inverted when g is odd. Every addressed channel gets
   the same frame, with the CS bits of the entry for the step's rank. A
   step that was aborted in the middle of a point leaves no trace, because
   the count restarts at every step.

Address feedback
   The DRAM echoes each frame on both lanes of the channel. In the raw
   capture, DQn (n = 0 to 6) carries bit 7g + n of the frame in UI 4g to
   4g+3. Those 112 bits are compared. DQ7 and DMI are not compared, and
   the DMI mode does not apply.

Matching beats
   Each lane matches its beats in order with its outstanding training
   reads and raw-capture requests. A read beat that meets a raw-capture
   request at the head of the order, a raw capture that meets a read, and
   any beat with nothing outstanding are stray. They are not compared and
   do not advance the order. A stray beat is the step error STRAY_READ
   while a search step measures its points (see Aborts and errors), and
   it is ignored in other entries, in Vref-set runs and in exit
   sub-sequences.

Error counters
   Each pin counts its failing bursts over every compared beat, including
   the beats of lanes outside the lane mask in an addressed channel,
   saturating at 65535. The counters do not separate ranks. The beats of
   a gate step are compared with the entry's pattern and counted too,
   although the gate level itself is taken from the preamble detect
   alone. START and RESUME clear the counters, and also forget any
   training read that never returned.

Live codes and updates
----------------------

Once training has released the bus and traffic runs, a live code changes
only in an update window: the window of a granted PHY update, or of a
controller update the block acknowledged. In it a code moves by at most
one fine step, and every code of the window changes in the same cycle.
The other changes are a commit while the block holds the bus, a reload of
the stored set point while it holds the bus (see Aborts and errors), the
drop of the trial codes and the reload under a bus kept through a core
reset (see Clocks and resets), a set-point switch and the restore after a
power collapse.

Pending steps
   Tracking keeps one pending step per read and write code (up, down or
   none). A new step in the direction of the pending one leaves it
   pending. A new step against it cancels it, so the code has no pending
   step and the window leaves the code where it is. A new step for a code
   with none becomes pending. The steps come from drift tracking. A commit of a code, a set-point switch and a
   reload of the code's row clear its pending step. A re-measure commit
   keeps it. A core reset clears every pending step.

Batching
   The batching age counts from the first step that becomes pending while
   no step is pending. A PHY update is requested once it has passed and a
   step is still pending. A step that arrives in cycle t is pending from
   cycle t+1, and a cancel or a clear in cycle t leaves it not pending from
   cycle t+1. A batch ends in the first cycle in which no step is pending,
   so a step cancelled or cleared while another stays pending still counts
   for the age. A window also ends the batch in its window cycle, and so
   does a switch in its first acknowledge cycle. A step still pending in
   the next cycle starts a new batch there.

   Let s be the first cycle of a batch and A the batching age. The request
   rises in cycle c+1 for the first cycle c of the batch with c >= s+A in
   which nothing holds it back, so a first step that arrives in cycle t
   raises it in cycle t+A+2 at the earliest. A step cancelled in cycle c
   itself does not stop the request. Once raised, the request stays up
   until its acknowledge, and its window applies whatever is pending then,
   possibly nothing. For example, with an age of 600, a step that arrives
   in cycle t and is cancelled in cycle t+100 raises no request. If a step
   of another code arrived in cycle t+50 and is still pending, the request
   rises in cycle t+602.

   It is not requested while a training sequence runs, a low-power request
   is acknowledged or a restore is in progress. When the window bound of
   the programmed type is below 4 cycles, no request is raised and
   CFG_ERROR is set instead. It is set once per batch, and once more after
   each change of the type or its bound that leaves the bound below 4.

PHY-update window
   The grant is the first cycle in which ``i_phyupd_ack`` is high under
   ``o_phyupd_req``. The block registers it, and its window is the cycle
   after the grant. In the window every pending step is applied and
   cleared, so a step that arrives up to and including the grant cycle is
   applied, and a step that arrives in the window cycle stays pending for
   the next window. A step is dropped when the code would leave 0 to
   1023, or when it moves the code toward an edge of its pin's last
   measured window and would end closer than the guard band to that edge
   (a step up needs a right distance above the guard band, a step down a
   left distance above it). A step away from an edge is never dropped for
   the guard band, so a code that a re-measure left inside the band can
   still walk back toward the center. An applied step keeps the window
   edges where they are, so a step up adds one to the left distance and
   takes one from the right distance (RES_RD_WIN, RES_WR_WIN), and a step
   down does the opposite. A dropped read step asks for a re-measure,
   unless its code is held (see Nudge), and a dropped write step sets
   RETRAIN. The new codes show at the ports in the
   second cycle after the grant, while ``o_phyupd_req`` is still high, and
   the request drops in the third cycle after the grant (3 cycles, within
   the limit of 4). No
   new request is raised until ``i_phyupd_ack`` has dropped, while
   ``o_ctrlupd_ack`` is high, or before ``i_ctrlupd_req`` has dropped after
   an acknowledge.

Controller update
   A controller update for the live FSP is acknowledged when training does
   not hold a granted bus, no PHY-update grant or window is in progress,
   no low-power request is acknowledged and no restore is in progress. It
   is acknowledged even while ``o_phyupd_req`` is waiting for its own
   acknowledge, because a DFI controller does not acknowledge a PHY update
   while its own request is up. ``o_ctrlupd_ack`` rises in the cycle after
   the request is seen, and that first acknowledge cycle is the window.
   The acknowledge stays high for exactly two cycles, so the new codes
   show while it is high. ``o_phyupd_req`` stays up. The window it later
   opens applies whatever is pending then, possibly nothing.

Re-measure commit
   A re-measure (see Drift tracking) ends with a read commit that replaces
   the read windows of the pins of its lanes and rank, measured around the
   live codes. The live read codes, the read Vref and the two-region flags
   are kept, so the read codes move only through later update windows.
   RES_RD_WIN shows the new windows from the cycle after the commit.

Set-point switch
   A controller update naming another FSP is a switch. When training holds
   a granted bus, the block first aborts the sequence with the cause
   ABORT_FSP: it stops issuing, drains in-flight reads, returns the code
   ports to the live codes, runs the step's exit sub-sequence with the old
   codes and the old DRAM write Vref, and releases the bus (its request
   and then the grant have dropped). The re-measure sub-sequence runs its
   remaining entries instead of an exit sub-sequence (see Stopping the
   re-measure sub-sequence). Only then does it raise
   ``o_ctrlupd_ack``. A wait that is already counting when the switch
   arrives runs to its end first, so a switch during a WAIT entry or the
   wait after a frame is acknowledged up to 65,535 cycles later, plus
   the drain and the exit sub-sequence of a search step. The 200-cycle
   limits below count from the rise of the acknowledge, not from the
   request. When the block's bus request is still waiting for
   its grant, the switch is acknowledged at once, and the sequence is
   aborted with ABORT_FSP without issuing a frame.

   In the first acknowledge cycle the pending steps are discarded (they
   are not applied and stay owed to drift tracking), and the set-point
   store starts the swap. It writes the live set back to the old FSP's
   rows where the rules of the set-point store allow, then loads the new
   FSP's codes, windows and DRAM write Vref into the live state. The code
   ports show each loaded row from the cycle after its load, and the
   acknowledge stays high until the cycle after the last row is loaded,
   so every new code shows while it is high. The acknowledge drops within
   200 cycles of its rise. The target is the live FSP from the end of the
   swap. A reloaded window is a saved window, whose margins saturate at
   127, so it is never wider than the one saved.

   A switch to an untrained FSP keeps the live codes, makes the target the
   live FSP and sets FSP_UNTRAINED. Its acknowledge also stays high until
   the store has finished (a write-back of the old FSP may come first),
   and drops within 200 cycles of its rise. The limit of 4 cycles applies
   to a controller update for the live FSP only.

Restore
   While the block restores its state after a power collapse, no
   controller update is acknowledged and no PHY update is requested. A
   request waiting at the end of the restore is then handled as above.

Drift tracking
--------------

Once training has released the bus, the block keeps the live read and
write codes centered by two kinds of tracking. In-band tracking watches
the edge-sampler bits of the controller's own reads and steps read codes.
Oscillator tracking runs the DRAM's DQS interval oscillators at a fixed
interval and steps the write codes, and also the read codes when in-band
tracking is not used. Both produce pending steps of one fine step, which
the update windows apply (see Live codes and updates). Tracking runs on
the ungated clock, and STATUS.busy is not raised by it except while one
of its sub-sequences runs.

Settings come from TRACK_CFG, OSC_CFG, OSC_THR, NUDGE_CFG and SUBSEQ,
through the configuration shadow like every other register. Every read
code is owned by exactly one loop. With in-band tracking built and
enabled, the read codes belong to the filters, and the DQO oscillators and
the nudge make no read steps. Otherwise the read codes are tracked by the
DQO oscillators and the nudge. The write codes always belong to the DQI
oscillators.

Step requests
~~~~~~~~~~~~~

A step names one rank, one kind (read or write) and, per pin, up, down or
nothing. Steps are queued per rank and kind, and one rank and kind is
passed to the pending steps per cycle, taking the queued ranks and kinds
in turn. A new step in the direction of the one queued for a code leaves
it queued, and a new step against it removes both, so nothing is passed
for that code. The pending steps follow the same rule (see Live codes and
updates), so a step that its own filter reverses before the window is
cancelled rather than undone in a second window. Without per-bit deskew a lane's step is made on
all nine pins of the lane. A set-point switch empties the queue. A commit
of read or write codes (a re-measure commit excepted) removes the queued
steps of that kind for the lanes and rank it wrote.

Up means a larger code (a later sampling point). Every step of one code
becomes pending in the order it was made.

In-band tracking
~~~~~~~~~~~~~~~~

Built when ``INBAND_TRACKING`` is 1 and enabled by TRACK_CFG bit 0. With
per-bit deskew there is one loop filter per read pin and rank (144), and
without it one per lane and rank.

* A beat counts when ``i_rd_valid[l]`` is high, ``i_rd_capture[l]`` is
  low, the block did not hold the command bus in that cycle, and
  ``i_rd_rank[l]`` is below ``NUM_RANKS``. It counts for the filter of its
  rank.
* An early bit says the sampling point is early. A pin's filter adds
  ``i_rd_early`` minus ``i_rd_late`` of its pin (+1, 0 or -1) to its sum.
  A lane's filter adds the number of early bits of the lane's nine pins
  minus the number of late bits.
* The sum is a signed value saturating at -511 and +511. After the beat
  is added, a sum at or above the up limit asks for one step up of the
  read code and a sum at or below minus the down limit asks for one step
  down. The sum then restarts at 0 with the next beat.
* The limit is the threshold (TRACK_CFG bits 23:16, where 0 acts as 1).
  A step against the filter's last step direction needs the threshold
  plus the hysteresis (TRACK_CFG bits 31:24). So after a step up, the
  down limit is threshold plus hysteresis and the up limit the
  threshold. A filter with no step yet uses the threshold both ways.
* A set-point switch clears every filter (sum 0, no last direction). A
  read commit that is not a re-measure clears the filters of its rank and
  lanes, and every load of a lane's stored rows (a reload, a restore or
  the row loads of a switch) clears the filters of that rank and lane. A clear in cycle t discards
  the beats up to cycle t and counts the beats from cycle t+1. Disabling
  in-band tracking clears every filter.
* The step asked for by the beat of cycle t arrives no earlier than
  cycle t+6 and no later than cycle t+5+2 x ``NUM_RANKS``, unless a clear
  removes it, and is pending from the next cycle. A grant six cycles after
  the beat therefore applies the step in its window (see PHY-update
  window).

Example
   Threshold 4, hysteresis 2, one pin: four early beats ask for one step
   up. Then six late beats reach -6, the threshold plus the hysteresis,
   and ask for a step down. Since the last step was down, the next step
   up needs six early beats.

Oscillator tracking
~~~~~~~~~~~~~~~~~~~

Enabled by TRACK_CFG bit 1. Each rank has one DQI and one DQO oscillator
per channel. Oscillator (rank r, lane l) is the DQI oscillator of channel
l/2 when l is even and its DQO oscillator when l is odd. Each keeps a
16-bit baseline with a valid bit (reset 0 and invalid), its last count
with a valid bit, and at most one step in flight. The baselines are live
state and a core reset keeps them. A core reset forgets the counts and
the steps in flight, and a code that a cut step had already moved keeps
its new value while the baseline stays where it was. The next count then
owes that step again, so such a code ends one step ahead of its
oscillator's account. Disabling oscillator tracking stops new oscillator
steps at once. A step already in flight is applied or dropped as usual,
and the nudge still makes the steps handed to it.

Rounds
   A round runs the oscillator start sub-sequence (SUBSEQ bits 6:0),
   waits at least the run time (OSC_CFG bits 31:16) after it ends, with
   the bus released, and then runs the oscillator read sub-sequence
   (SUBSEQ bits 14:8). The start sub-sequence of the next round is asked
   for once the interval (OSC_CFG bits 15:0) has passed since the previous
   round ended or was cancelled, or since oscillator tracking was
   enabled. Asked for means the request is made in the first cycle in
   which the interval has passed, no sequence or sub-sequence runs or is
   being asked for, the bus is not held, no low-power request is being
   accepted or acknowledged and no switch takes effect. Both requests are
   made no earlier than the interval or run time and, when nothing holds
   them back, no more than 2 cycles later. A round is in progress from its
   start request until its read sub-sequence ends. The wait for the
   interval is not part of a round, so a switch or a low-power request
   leaves the interval counting.

Due round
   A commit that invalidates a baseline (see Baselines), and a load that
   gives a baseline a clear valid bit (a switch, a reload or the restore
   after a power collapse), make a round due at once. While a round is
   due, its start sub-sequence is asked for without waiting for the
   interval, in the first cycle in which oscillator tracking is enabled
   and the other conditions above hold, and when nothing holds it back no
   more than 2 cycles later. The round stays due until the read
   sub-sequence of a round that was not cancelled ends. A switch, low
   power, disabled oscillator tracking or a cancelled round in between
   therefore leave it due, and the restore brings it back with the
   invalid baselines it loads. The interval of the round after the one
   that ends it counts from its end as above.

   Commits come only while a run holds the bus, so the request waits for
   the run's release cycle r. With oscillator tracking enabled in the
   configuration the run started with, the start sub-sequence is taken in
   cycle r + 2, and when TRACK_CFG was written during the run to enable it,
   in cycle r + 3 (see Configuration shadowing). When a TRACK_CFG write
   made while no sequence runs enables it later, the start sub-sequence is
   taken in cycle x + 2, where x is the take cycle that a CTRL write with
   the same setup edge would have. A re-measure due in the same cycle goes
   first (see Re-measure and retrain requests).

Cancel
   A set-point switch, a low-power request being accepted or acknowledged,
   disabling oscillator tracking or a commit that invalidates a baseline
   cancels a round in progress. A round waiting for its run time ends at
   once. A round whose sub-sequence was asked for lets it run, and nothing
   more of the round follows. Count bytes are taken only while the read
   sub-sequence of a round that has not been cancelled runs. A commit
   cancels from the cycle after it, so no baseline is taken from
   oscillators that ran before the commit. After a low-power request
   cancels a round, the next interval counts from the end of the
   sub-sequence that was asked for, or, for a round waiting for its run
   time, from the cycle in which the request is first seen.

Counts
   A count is two MRR values (see Mode-register reads) of one rank and
   lane: the low byte (destination 1) and then the high byte
   (destination 2). The high byte completes the count with the last low
   byte of the same rank and lane in the same read sub-sequence. A high
   byte without one is ignored. Count bytes of a rank at or above
   ``NUM_RANKS`` are ignored.

Baselines
   A completed count of an oscillator with no valid baseline becomes its
   baseline, and no step or retrain follows from it. A commit of write
   codes (a re-measure commit excepted) of a rank invalidates the DQI
   baselines of that rank for every channel with a lane in the commit's
   lane mask, and a commit of read codes does the same for the DQO
   baselines. The first round after training, which the commit makes due
   at once (see Due round), therefore takes the baselines. The set-point
   store saves and loads baselines with their valid bits (see Set
   points). A load replaces the baseline and valid bit
   and forgets the oscillator's count and step.

Owed steps
   Let d = count minus baseline. While the count and baseline are valid,
   the oscillator is tracked, no step of it is in flight and the step
   threshold (OSC_THR bits 7:0) is not 0, an oscillator with d at or
   below minus the threshold owes a step up, and one with d at or above
   the threshold owes a step down. The step is made on the write codes of
   both lanes of the channel (DQI) or on their read codes (DQO) for the
   oscillator's rank, 18 codes in all. The DQI oscillators are always
   tracked. The DQO oscillators are tracked only when in-band tracking is
   not built or is disabled. Otherwise their baselines are still taken,
   but they make no steps and no retrain.

   Once every one of the 18 codes has moved, the baseline moves one
   threshold toward the count (down after a step up, up after a step
   down, clamped to 0 and 65535) and the step is no longer in flight. If
   d still reaches the threshold, the next step follows. An oscillator
   therefore owes one step per whole threshold its count moved, and they
   are made one per window at most.

   While a nudge step of one of the 18 codes is outstanding (see Nudge),
   the oscillator makes no new step, so the two never pull one code at
   once. The step follows once the nudge step has been applied or dropped.

   A step dropped at the guard band or discarded by a switch stays owed.
   The codes that an update window found pending and dropped are asked
   for once more right after that window. A code whose pending step the
   window kept (a re-measure commit in the window cycle) is not dropped
   and waits for the next window. If a window drops codes of a DQI step
   again, they are asked for again only when the oscillator's next count
   arrives, and then once. A step that cannot be applied is therefore
   tried once per round, and does not raise a PHY update or a retrain
   event every batching age.

   A DQO step whose codes are dropped a second time hands those codes to
   the nudge instead. They count as moved for the baseline, and the
   step's direction is added to the nudge debt of each of them (see
   Nudge). The oscillator is then free to make its next step, and once it
   owes none the nudge makes the missed one or, at the guard band, drops
   it and asks for a re-measure. A switch forgets every count and
   every step in flight, so the count of the next round decides again
   against the baseline of the new set point. A commit that invalidates a
   baseline also forgets the oscillator's count and step.

Example
   Threshold 8, baseline 1000, a DQI count of 979 (d = -21): the channel's
   write codes owe two steps up. After the first has moved all 18 codes
   the baseline is 992, after the second 984, and d = -5 owes nothing
   more. A retrain threshold of 20 raises a retrain event on that count.

Re-measure and retrain requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Re-measure
   A read step dropped at the guard band, unless its code is held, or the
   periodic re-measure timer (see Nudge), asks for the re-measure sub-sequence (SUBSEQ bits 22:16).
   It is asked for under the same conditions as a round's sub-sequence
   and before a round's sub-sequence due in the same cycle. Further
   requests before the re-measure sub-sequence has made its first commit
   add nothing. A request made in or after the cycle of its first commit,
   while it still runs, asks for one more re-measure after it ends, so a
   step dropped for a code that the running re-measure has already
   measured is not lost. A re-measure that is queued and
   not yet asked for is forgotten on a set-point switch, a read commit
   that is not a re-measure commit, a load of stored rows (a reload or a
   restore after a power collapse) and a core reset.

Retrain event
   A tracked oscillator whose new count is more than the retrain
   threshold (OSC_THR bits 27:16) away from its valid baseline, or a
   write step dropped at the guard band, or a read code becoming held (see
   Nudge), is a retrain event. It sets
   RETRAIN. When TRACK_CFG bit 2 is set it also starts a retrain (see
   Retrain) under the same conditions as a sub-sequence request, after any
   re-measure or round sub-sequence due in the same cycle, so a hold
   raised during a re-measure starts its retrain after the re-measure
   ends. Further events before the retrain starts add nothing. A switch
   forgets a retrain not yet started, and so do START and RESUME taken in
   its take cycle or the cycle before (see Requests that arrive together).

Request timing
   A request that nothing holds back has the take cycle (see Take cycle)
   given below. One that a running sequence or retrain holds back is
   taken in the second cycle after that run's release cycle, and one that
   a running sub-sequence holds back in the third.

   .. list-table::
      :header-rows: 1
      :widths: 32 68

      * - Source
        - Take cycle
      * - read step dropped at the guard band (re-measure), write step
          dropped at the guard band (retrain)
        - the fourth cycle after the grant of the PHY-update window that
          drops it (see PHY-update window)
      * - periodic re-measure timer
        - I + 2 cycles after the last cycle in which the timer was 0
          (interval I, see Periodic re-measure). After a re-measure
          sub-sequence that cycle is the second after its release cycle
          r, so the next request is taken in cycle r + I + 4. After a
          write of NUDGE_CFG or TRACK_CFG that starts the timer while no
          sequence runs, it is the cycle after the take cycle x that a
          CTRL write with the same setup edge would have, and the request
          is taken in cycle x + I + 3.
      * - oscillator count past the retrain threshold
        - The count is completed by an MRR value of the oscillator read
          sub-sequence, so the retrain is taken in the third cycle after
          that sub-sequence's release cycle. RETRAIN is set earlier.
          When it is enabled, ``o_intr`` bit 2 rises in the sixth cycle
          after the read beat that completes the count (``i_rd_valid``
          high and ``i_rd_capture`` low on lane L of the high byte's MRR
          entry), provided the values of the earlier MRR frames are in.
      * - read code becoming held
        - the walk ends inside the re-measure sub-sequence (see Walk), so
          the retrain is taken in the third cycle after its release cycle

Nudge
~~~~~

The DQO oscillators follow the change of the read eye since their
baseline, but not the error the read code started with. The nudge removes
that static error. It works on the untracked read codes, which are every
read code when in-band tracking is not built or is disabled (TRACK_CFG
bit 0) and none otherwise. A code here is a pin's read code with per-bit
deskew and a lane's read code without it, where the lane's pin 0 stands
for the lane.

Periodic re-measure
   NUDGE_CFG bits 23:0 give the interval I in core cycles, and 0 turns the
   timer off. While I is not 0 and oscillator tracking is enabled, the
   timer counts core cycles. When it reaches I, a re-measure is queued as
   if a read step had been dropped at the guard band, and the timer
   restarts at 0. The timer also restarts at 0 when I is 0, when
   oscillator tracking is disabled, at the end of every re-measure
   sub-sequence, on a set-point switch, on a read commit that is not a
   re-measure commit, on a load of stored rows and on a core reset.

Debt after a re-measure
   A re-measure commit of rank r and a lane mask gives every untracked
   read code of rank r in those lanes a new nudge debt, which replaces its
   old one. The debts are formed by the walk below, one lane per cycle.
   Let s be the cycle in which the walk takes the code's lane, a and b
   the code's live left and right distances in cycle s (the values the
   commit wrote, moved by the steps applied since, see Re-measure), p its
   pending step in cycle s (+1 up, -1 down, 0 none), whether it came from
   the nudge or the oscillator, and o the steps still owed to it in cycle
   s, steps up counting +1 and steps down -1. o is the sum of three parts:

   * A nudge step of the code that is outstanding and not pending counts
     +1 (up) or -1 (down).
   * The step in flight of the DQO oscillator of the code's channel and
     rank counts +1 (up) or -1 (down) while it has neither moved the code
     nor is pending for it, and 0 otherwise.
   * The further steps are the whole thresholds between the count and the
     baseline that the step in flight leaves behind. That
     baseline is the present one moved one threshold as under Owed steps
     (down after a step up, up after a step down, clamped to 0 and 65535),
     or the present one when no step is in flight. They count positive
     when the count is below that baseline and negative when it is above.
     They are 0 unless the oscillator is tracked, its count and baseline
     are valid and the step threshold is not 0. When there are more than
     15, the new debt is 0, and the code waits for the next re-measure.

   Then

   * e = (b - a) / 2, rounded toward zero, is the re-measured window's
     center relative to the code. A center half a step from a code
     therefore counts as on the code.
   * d = e - p - o is the offset from the center that no step already
     made or owed removes.
   * With the nudge distance D (NUDGE_CFG bits 27:24), the debt is
     d - D when d > D, d + D when d < -D, and 0 otherwise. Additions to
     the debt (see Steps) made in cycles s+1 to s+5 are added to it, and
     the sum is kept within -31 to +31.

   Codes outside the commit's rank and lanes keep their debt. The new debt
   is in place in cycle s+6. From the cycle after the commit until then,
   the code asks for no nudge step. Up to cycle s its old debt and any
   outstanding nudge step are handled as before, and an addition in those
   cycles goes to the old debt, which the new one then replaces. A clear
   below in cycles s to s+5 removes the new debt, and the code keeps the
   cleared state.

   A nudge step outstanding in cycle s is counted exactly once, in p or
   in o, and is detached from the debt. A window that applies it charges
   nothing. A window that drops it in cycles s to s+5 leaves as the new
   debt only the additions made after that window, and a window that
   drops it later sets the debt to 0 like any dropped nudge step.

Walk
   One shared path forms the new debts and holds. Each rank has a set of
   lanes still to be walked. A re-measure commit of rank r in cycle t adds
   its lanes to the set of rank r from cycle t+1, merged with any lanes
   already there. In every cycle in which a set is not empty, the walk
   takes exactly one lane. It stays on the rank it took in the cycle
   before while that rank's set is not empty, and otherwise takes the
   lowest rank whose set is not empty. Within the rank it takes the lowest
   lane of the set. The lane taken leaves the set in the next cycle,
   unless a commit in the same cycle adds it again.

   So a commit of rank 0 and lanes 2, 5 and 6 in cycle t with no walk in
   progress has lane 2 taken in cycle t+1, lane 5 in t+2 and lane 6 in
   t+3, and their debts are in place in cycles t+7, t+8 and t+9. A walk
   of all eight lanes of one rank takes 8 cycles, and its last debts are
   in place 14 cycles after the commit. A second commit of the same rank
   while the walk runs joins it, and one of the other rank is walked when
   the first rank's set is empty. A lane of the second commit that was
   walked already is walked again on its new distances, and that later
   debt stands.

   The walk of rank r is in progress from the cycle after a commit adds
   lanes to its set until every lane it took has its debt in place or has
   been cancelled by a clear. A clear of a rank and lane (see Clears) in
   cycle t removes the lane from the rank's set from cycle t+1 and cancels
   every code of it that the walk took in cycles t-5 to t. Those codes
   place no new debt and no hold and raise no retrain event. A clear in
   the cycle of a commit of the same rank and lane wins, so the lane is
   not added. A set-point switch empties both sets and ends both walks.

   The re-measure sub-sequence holds its END until no walk is in
   progress and the walks' retrain events are raised, so every hold of
   the re-measure and its event are in place before the bus is released.

Held codes
   A re-measure commit holds a read code when both its distances a and b
   of cycle s (see Debt after a re-measure) are at or below the guard band G (TRACK_CFG bits 13:8) and, for
   a code the nudge works on, d - D, d + D or 0 above is not 0. No step
   toward either edge can then be applied, so neither the nudge nor an
   in-band filter can move the code. With in-band tracking enabled the
   test on a and b alone decides. The hold is decided on the values of
   cycle s and takes effect in cycle s+6, with the new debt. A clear below
   in cycles s to s+5 removes it and raises nothing.

   A held code gets the debt 0 in place of the new debt and keeps it at 0
   while it is held. A read step of the code that an update window drops
   at the guard band asks for no re-measure, whichever loop made it. The
   one exception is a DQO step that a held code drops a second time and
   so hands to the nudge (see Owed steps), which adds nothing to the debt
   and asks for one re-measure. A held code whose eye drifts is therefore
   measured again about once per oscillator step, and never more often.
   The DQO oscillator and the in-band filter still make steps for the
   code, and the update windows apply or drop them as for any code.

   A code that becomes held is a retrain event (see Re-measure and
   retrain requests). The codes that one walk of a rank holds raise one
   event. The walk keeps the lanes in which a code became held, and a
   clear removes its lanes from them. When the walk has ended with any
   such lane left, the event is raised in the next cycle, and HOLD_INFO
   records the walk's rank and the lowest of those lanes. If the walks of
   both ranks end in the same cycle, the event of rank 0 is raised first
   and that of rank 1 one cycle later. A code that is held already and
   that a later commit finds without room stays held and raises no event.

   The hold of a code ends when a later re-measure commit of its rank and
   lane does not hold it, and on every clear below (a retrain's read
   commit among them). The debt of that commit then applies as above.

   Example
      G = 4, D = 1, a code at 150 with a re-measured window from 147 to
      153 (a = 3, b = 3) and no pending or owed step: e = 0 and the debt
      is 0, so the code is not held. After the eye narrows and shifts so
      that the next re-measure writes a = 0 and b = 4, e = 2, d = 2 and
      the debt would be +1, but both distances are at or below G, so the
      code is held, RETRAIN is set and HOLD_INFO names the code's rank and
      lane. Had the commit written a = 7 and b = 4 with two oscillator
      steps down still owed (a debt of +1), the code would not be held,
      because a is above G and the owed steps make room above it.

Steps
   A code with a debt other than 0 asks for one step toward the center
   (up for a positive debt) through the step queue, in a cycle in which
   it has no pending step, no nudge step outstanding, and its oscillator
   has no step in flight and owes none (see Owed steps). The oscillator's
   steps therefore go first, and a step of all 18 codes of a channel in the
   direction its oscillator owes is always the oscillator's. The step is
   outstanding from that cycle until an update window applies or drops
   it, or a clear below ends it. A window that keeps it pending (a
   re-measure commit in the window cycle) leaves it outstanding. If a
   window moves the code, the step is charged and the debt moves one
   toward 0. If a window drops it (code range end or guard band), the
   debt becomes 0 and no more steps are asked for until the next
   re-measure, which the dropped step asks for. A detached step dropped
   by a window ends the debt in the same way. A step detached by a
   re-measure is otherwise handled as described above. A code whose debt is paid
   therefore sits D steps from e, unless another loop has moved it since.

   A DQO step handed to the nudge (see Owed steps) adds its direction to
   the debt of a code that is not held (+1 up, -1 down), kept within -31
   to +31.

Clears
   The nudge debt of a code becomes 0, an outstanding nudge step ends and
   a hold ends on a set-point switch (all codes), on a read commit that is not a
   re-measure commit (the codes of its rank and lanes), on a load of a
   lane's stored rows (that rank and lane, on a reload or a restore) and
   on a core reset. While in-band tracking is enabled every debt is kept
   at 0 and no nudge step is asked for.

Example
   D = 1, a code at 150 with a re-measured window from 140 to 166 (a = 10,
   b = 16) and no pending or owed step: e = 3, d = 3 and the debt is +2.
   Two steps up follow, one per window, and the code ends at 152, one
   below the center 153. Had the code's oscillator owed a step up that
   was still queued, o = +1, d = 2 and the debt +1, so the code ends at
   152 all the same. With a = 11 and b = 16 (center 152.5), e = 2 and
   d = 2, and the debt is +1.

   Take the first window again, with a step threshold of 8, a baseline
   of 1000 and a DQO count of 975, so the oscillator owes three steps up. Its first step
   is pending (p = +1), and the baseline it leaves behind is 992, two
   whole thresholds above the count, so o = +2. Then d = 3 - 1 - 2 = 0
   and the debt is 0. The three oscillator steps take the code to 153.

Error budget
~~~~~~~~~~~~

The tracking target is that every applied read code stays within 2 fine
steps of its pin's true center while the eye drifts by one fine step per
20,000 cycles, with edge jitter of up to 3 fine steps. We split the
error into five terms. With the recommended settings below the in-band
terms add up to 1.72 for an undisturbed loop. The oscillator terms add
up to 2.08 when the worst delay of each kind falls on one step, which
is over the target, so the minimal build holds it only while they do not
all fall on one step. The figures assume the traffic of the target
(random reads in half the cycles, spread over four channels
and two ranks), which gives each pin and rank at least one read beat per
16 cycles (beat rate 1/16). With the jitter uniform over plus and minus
J = 3 steps, a beat whose code sits x steps after the true center gives
an early bit with probability (J - x) / 2J and a late bit with
probability (J + x) / 2J, so its mean contribution to a filter sum is
-x / J and its variance about 1.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Term
     - In-band (default build)
     - Oscillator and nudge (minimal build)
     - Source
   * - Trained center error
     - 0
     - 0.5
     - The filter removes it. Without in-band tracking, the worst trained
       center measured with the recommended settings (below). Rounding to
       the nearest code alone can take the whole half step, so this is a
       measured figure and not a bound.
   * - Dither around a fractional center
     - 1.0
     - 1.0
     - One wrong-way filter step (below). An oscillator steps once the
       difference of two whole counts reaches one threshold, which can take
       a whole step of drift.
   * - Lag behind the ramp
     - 0.22
     - 0.55
     - Filter lag and batching age, or a round, the wait for its count, a
       re-measure ahead of it, the batching age and a retry after a drop at
       the guard band, at one step per 20,000 cycles.
   * - Rounding to a code
     - 0.5
     - 0
     - A code sits up to half a step from a fractional center. In the
       minimal build it is part of the center term.
   * - Drift into the first baseline
     - 0
     - 0.03
     - The filters keep no baseline. The oscillators count from the drift
       of the first round after training (below).
   * - Sum
     - 1.72
     - 2.08
     -

In-band filter
   A filter step needs T net counts. From a code half a step from the
   center (the worst code the loop settles on), a step the wrong way has
   probability about exp(-2 (0.5 / J) T) = exp(-T / 3). T = 48 makes it
   about 10^-7 per step, so the dither term is one wrong-way step and a
   second one before the first is undone is not counted. With per-bit
   deskew, a pin whose center lies half a step from its codes and nothing
   but jitter, fewer than 1 in 10,000 filter steps may move a code away
   from its center, and no code may get more than 1.5 steps from it. A
   lane filter sums nine pins and decides about nine times faster, so the
   beats it takes while its step waits for a window can fire a second
   step the same way. For it only the 1.5-step bound holds. From a constant offset of
   one step, every code must reach its center within 2,000 cycles at a
   beat rate of 0.35 per cycle, pin and rank, and never get more than one
   step from it.

   A wrong step still pending when the filter reverses it is cancelled,
   and one already applied is undone after T + H counts at 0.5 per beat,
   112 beats or about 1,800 cycles, inside the batching age. Under the
   ramp the code stays put for one step of drift (1,250 beats), and the
   sum must gain T in that time, so the mean lag is J x T x 16 / 20,000 =
   0.12, and the batching age adds 2,048 / 20,000 = 0.10. The sawtooth of
   one step around that mean is the rounding term. A first-order loop
   holds the budget, so no rate path is built. The hysteresis only keeps a
   code whose center lies near a half step from stepping back and forth,
   and a larger H would delay the undoing of a wrong step, so it stays at
   a sixth of T. The column leaves out the beats that a round or a
   re-measure keeps from the filters while it holds the bus, and the
   batching age that a step dropped at the guard band waits again.

Oscillator and nudge
   With the step threshold equal to the oscillator's counts per fine step
   (8 in the reference DRAM), one oscillator step is one fine step of
   mean drift. A count and its baseline are whole counts, so their
   difference can still be one count short of the threshold when the
   drift since the baseline is almost a whole threshold. The code then
   lags by up to one step before the step is owed.

   Counts are one round apart: the interval, the run time and the two
   sub-sequences, about 4,770 cycles with an interval of 4,096 and the
   sub-sequences of the tracking test. A count is read up to the run time
   and the read sub-sequence after the oscillators ran, and its step then
   waits up to the batching age and the grant. The budget takes a grant
   within 50 cycles of the request (the controller model of the tests
   grants within 2 to 40). The lag of an undisturbed step is therefore
   (4,096 + 2 x 512 + 2,048 + about 350 for the sub-sequences and the
   grant) / 20,000 = 0.38, and the interval of 8,192 of the reset value
   makes it 0.58.

   Two delays come on top. A round that waits behind a re-measure (about
   1,300 cycles for one rank) is counted 0.07 later. An oscillator step
   that a window drops at the guard band is asked for again after that
   window and waits one more batching age and grant, 0.10, while its
   re-measure runs. With both, the lag is 0.55.

   The trained center term is the worst of ``top_train_accuracy_min``
   (64 lanes over 8 trainings with jitter 3 and 32 fine passes). The
   voted edges can be off by part of a step and the rounding adds up to
   half a step on top, so a single training can exceed it.

   The nudge distance of 1 leaves the code within one step of the
   re-measured center, so the nudge does not chase the fraction of a step
   that the oscillator has not yet owed. The periodic re-measure only has
   to catch static error, so its interval is long.

First baseline
   A commit of read codes invalidates the DQO baselines, and the first
   count after it becomes the baseline (see Baselines). The oscillator
   then follows the drift since that count, so the drift between the
   commit and the count stays in every later step. A re-measure and the
   nudge take it out only where it leaves the code more than the nudge
   distance from the re-measured center, so the budget counts it in full.
   The round after the commit is due at once (see Due round), and its
   count is taken at most the start sub-sequence and the run time after
   the training run's release, about 550 cycles or 0.03 of a step. This holds when oscillator tracking is enabled by the end of
   the training run. Each cycle from the release to a later enable adds
   1/20,000 of a step.

Recommended settings
   .. list-table::
      :header-rows: 1
      :widths: 40 20 40

      * - Setting
        - Value
        - Register
      * - Early/late threshold T
        - 48
        - TRACK_CFG bits 23:16
      * - Hysteresis H
        - 8
        - TRACK_CFG bits 31:24
      * - Guard band
        - 4
        - TRACK_CFG bits 13:8
      * - Batching age
        - 2,048
        - UPD_CFG bits 31:16
      * - Oscillator interval
        - 4,096 (minimal build), 8,192 (default build)
        - OSC_CFG bits 15:0
      * - Oscillator run time
        - 512
        - OSC_CFG bits 31:16
      * - Oscillator step threshold
        - counts per fine step (8)
        - OSC_THR bits 7:0
      * - Periodic re-measure interval
        - 250,000
        - NUDGE_CFG bits 23:0
      * - Nudge distance
        - 1
        - NUDGE_CFG bits 27:24
      * - Fine passes of the read and write eye
        - 5 (32 passes)
        - PROFILE word 3 bits 18:16

   In the default build the DQO oscillators make no read steps, so the
   oscillator interval serves only the write codes and keeps its reset
   value. A re-measure of both ranks takes about 1,500 cycles. With a
   window of 40 steps and a guard band of 4, a pin can drift about 11
   steps between guard-band re-measures, so the target ramp needs about 23
   of them in 5,000,000 cycles, and the periodic interval adds 20.

Set points and retention
------------------------

The block stores four set points. For every rank below ``NUM_RANKS`` and
every lane, a set point holds the read and write codes of the nine pins,
their read and write windows as left and right margins saturated to 127,
the two-region flags, the read Vref, the DRAM write Vref, the gate code,
the read latency, the WCK code, the CA code of the lane's channel and the
lane's oscillator baseline with its valid bit (DQI in the even lane of a
channel, DQO in the odd lane). A load gives each channel the CA code
stored with its even lane. A window loaded from a set point is its saved
margins around the loaded code.

The valid bit of each set point, the live FSP and the retention flag are
always-on state. A core reset keeps them, and ``i_aon_rst_n`` clears the
valid bits and the retention flag and makes FSP 0 live. The live codes
are not changed by an always-on reset alone. The live state, with the
stored flag and the commit record below, is kept by a core reset alone
(see Clocks and resets). An always-on reset that meets a switch's
acknowledge or a restore lets the handshake end, and leaves FSP 0 live
with no valid bit and the retention flag clear. The live codes and
configuration are then undefined until the next training.

Live set stored
   The block keeps a flag (FSP_STATUS bit 9) that the live set equals the
   stored rows of the live FSP, apart from tracking updates made since.
   It is set when a SAVE ends, when a switch or a reload loads rows, and
   by a restore to its saved value. It is cleared by a reset of the live
   domain, an always-on reset, a commit of a training step (a re-measure
   commit does not clear it), a switch to an untrained set point and a
   core reset that cuts the load of rows by a switch, a reload or a
   restore. Such a reset begins in a cycle from the one in which the
   first loaded row shows at the code ports up to the one in which the
   last does. Any other core reset keeps the flag.

Commit record
   The block also keeps whether the live set was changed by a training
   commit since the live FSP's rows were last loaded or saved, which
   decides a reload. A SAVE, a switch and a reload that loads rows clear
   it, a restore sets it to its saved value, a training commit sets it,
   and a core reset that cuts the load of rows sets it too. A reset of
   the live domain clears it, and any other core reset keeps it.

SAVE
   A SAVE entry writes the live state of every rank and lane into the
   live FSP and sets its valid bit, then the next entry runs. It takes at
   most 4 * ``NUM_RANKS`` * 8 + 8 cycles. A core reset during a SAVE
   leaves that set point either with all of its old contents and its old
   valid bit, or with all of the new contents and the valid bit set. An
   always-on reset during a SAVE, up to the cycle in which the SAVE would
   end, makes the store write every row again once the reset has ended,
   into the set point that is live then. The SAVE therefore still ends
   with the valid bit set, within twice its time after the end of the
   reset. A switch that waits for such a SAVE is delayed by the same
   time, beyond its 200-cycle limit.

Switch
   In the grant of a controller update that names another FSP, the live
   state is first written back into the old FSP when that FSP is valid
   and the live set is stored. The written-back state includes the
   tracking updates and baselines since the load. Then, when the target
   is valid, all of its stored state replaces the live state, and every
   code is in place within 200 cycles of the grant. A switch that aborts a
   sequence is granted only after the bus is released (see Set-point
   switch). When the target is
   untrained, the live state is kept, FSP_UNTRAINED is set and the stored
   flag is cleared. Either way the target becomes the live FSP. A switch
   that a core reset cuts runs again after it (see Switch kept through a
   core reset). The write-back of the run again is left out when the cut
   swap had loaded a row, because the stored flag is then clear.

Reload
   When a search step fails or is aborted, and a training commit has been
   made since the live FSP's rows were last loaded or saved, the block
   reloads the live state from those rows before the exit sub-sequence
   runs, provided the live FSP is valid. Otherwise the live state is left
   as it is. The bus kept through a core reset reloads by the same rule
   when the cut run made a training commit, so such a reset leaves the
   PHY on the live FSP's rows. A SAVE entry that such a reset cuts leaves
   its set point with all of its old rows, which that reload brings back,
   or with all of its new rows, which leaves nothing to reload.

Collapse save
   A low-power request whose ``i_lp_wakeup`` is at or above LP_CFG's
   collapse threshold is acknowledged only after a collapse save. Once the
   block is idle (see Low power), it clears the retention flag, saves the
   live state of every rank and lane, the configuration registers from
   SEQ_CFG to PROFILE 3 word 3 as they read over APB, LOCK and the stored
   flag, and then sets the retention flag and raises ``o_lp_ack``. The
   save takes about 45 cycles. An always-on reset during the save starts
   it again once the reset has ended, as for a SAVE, so ``o_lp_ack`` is
   never raised for a collapse without the retention flag. When
   ``i_lp_req`` falls without a core reset after the save, the retention
   flag is cleared, because the copy is stale from then on. It is cleared
   at the end of the first cycle in which ``i_lp_req`` is low. A core
   reset that begins in that cycle or earlier is therefore the end of a
   power collapse (see Restore), and one that begins later is a plain
   core reset. An always-on reset that begins while a collapse is
   acknowledged clears the retention flag with ``o_lp_ack`` still high,
   so the collapse that follows restores nothing.

Restore
   A core reset that ends with the retention flag set is taken as the end
   of a power collapse. The block restores the configuration registers,
   LOCK, every live code, window, Vref and baseline, the stored flag and
   the commit record, bit-exact, and then clears the retention flag. The
   retention flag makes the core reset a reset of the live domain, so the
   code ports show their reset values from the second cycle of the reset
   until the restore loads them. The restore takes about
   45 cycles after the reset ends. Until it is complete, every APB access
   completes with PSLVERR and has no effect, no controller update is
   acknowledged and no low-power request is taken. A core reset during
   the restore starts it again, and a core reset during a collapse save
   leaves the flag clear, so nothing is restored. The interrupt registers,
   RES_SEL and the read-only registers are not saved and come back at
   their reset values. The sequence table keeps its contents in any case.

Storage
   The store is one 256-row SRAM of 256-bit rows. Each set point, rank and
   lane owns a code row and a window row in one of five banks of 32 rows,
   four in use and one spare. A SAVE or a write-back fills the spare bank
   and then, in one cycle, makes it the set point's bank and the old bank
   the spare. Bank 5 holds the retention copy of the live rows, and the
   first four rows of bank 6 the saved configuration, LOCK and flags. The
   bank map is always-on state beside the valid bits.

Low power
---------

A low-power request is acknowledged when no training sequence or
sub-sequence runs, no PHY update is requested or open, no controller
update or switch is in progress and the set-point store is idle. A
request at or above the collapse threshold is acknowledged after its
collapse save, a lighter one at once. A request that drops during the
collapse save is not acknowledged, and the flag is cleared again. No
PHY-update request is raised in the cycle a low-power request is accepted.
After a core reset, no low-power request is acknowledged until
``i_lp_req`` has been seen low, and none is taken during a restore. While
it is acknowledged the block raises no PHY-update request and does not
borrow the bus.

A request is taken in the first cycle in which ``i_lp_req`` is seen high,
apart from the two cases above. From the next cycle up to the first cycle
with ``i_lp_req`` low (up to the end of a collapse save that the request
does not outlast), no new run is taken: START, RESUME and a retrain are
ignored, and a sub-sequence request waits. A retrain waits at its source
like a sub-sequence request and starts once ``i_lp_req`` has been seen
low, except a retrain whose take cycle is the cycle after the request is
taken, which is forgotten, so a held code raises no second retrain event
for it. A run whose take cycle t is the cycle in which the request is
taken goes on. It raises ``o_trn_req`` in
cycle t + 2, or after its save for a retrain that saves first, and the
request is acknowledged after the run's release cycle.

Tracking runs with the APB clock stopped, because the store, the live
codes and the tracking unit are on the core clock.

Clock gating
   Each of thn_seq, thn_patgen, thn_cmp, thn_eye, thn_lvl and thn_gate runs
   on a clock opened only while it has work, shown on ``o_clk_en`` (see
   Status). Bit 4 is high while a CA-training or WCK-leveling step runs and
   bit 5 while a gate or read-latency step runs, each also in the cycle
   after. ``i_scan_mode`` opens every gate, and ``o_clk_en`` still shows
   the functional enables, not the opened gates.

Sequencer sleep
   Bit 0 is high only in the cycles in which thn_seq reads an entry,
   issues a frame, deposits an operand, takes an MRR beat or value, or
   changes its state, and it is not held the cycle after. It is low while
   the sequencer waits only for one of these, each of which raises it in
   the cycle it happens:

   * the end of the wait after a frame, of a WAIT entry, of a point's
     settle time or write-to-read wait, or of a point's read timeout, all
     counted by a timer on the ungated clock
   * a read beat (``i_rd_valid`` high, ``i_rd_capture`` low) on a lane
     that owes an MRR beat, or the deadline of an MRR value or of an owed
     beat
   * a point request, a point result, the end of a step or a Vref-set
     request from the search units, or a stray read
   * START, RESUME, a retrain or a table access
   * a sub-sequence request while no sequence runs, so a request that
     waited behind a sequence is taken in the cycle after its release
     cycle (see Bus borrowing)
   * the first cycle of an abort, from CTRL.ABORT or a set-point switch
   * the end of a nudge walk (see Walk), in the first cycle in which the
     END of the re-measure sub-sequence may be taken
   * the rise of ``i_trn_gnt`` after ``o_trn_req``, or its fall after it

   An abort does not shorten a wait that is already counting. The wait
   after a frame and a WAIT entry run to their end with bit 0 low, and the
   end of the count wakes the sequencer again. A set-point switch holds
   its abort until the sequence ends, but only its first cycle is a wake
   reason. For example, a switch that arrives 100 cycles into a WAIT
   entry of 20,000 cycles raises bit 0 for one cycle, and bit 0 then
   stays low until the WAIT ends.

   The MRR deadlines are kept apart from the wait timer, against a time
   base on the ungated clock, so a deadline can fall inside a WAIT entry.
   A value that is not in by its deadline raises MRR_TIMEOUT there as it
   would with the clock open, and a later beat is not taken. The timer
   and the time base are core state. A core reset clears them, and they
   are not always-on state.

   Sleeping moves no frame, read issue, write burst, raw request, MRR
   value or pulse of the block by a cycle. A low-power request is
   acknowledged only while no sequence or sub-sequence runs, asleep or
   not.

Aborts and errors
-----------------

An abort comes from CTRL.ABORT or from a set-point switch. A step error
comes from the step itself. Either ends the sequence the same way: the
running search step stops issuing, in-flight reads drain (at most
``read timeout`` cycles), the trial codes are dropped so the ports show
the last committed set, the step's exit sub-sequence runs, and the bus is
released. When the step fails or is aborted, the live set point is
reloaded (see Reload) before the exit sub-sequence. An abort during a
CMD, MRR, WAIT or SAVE entry lets the current frame or save finish and
runs no exit sub-sequence (the re-measure sub-sequence runs on to its END
instead, see Stopping the re-measure sub-sequence). The wait that follows
the frame, or the wait of the WAIT entry, runs to its end before the bus
is released, because it carries DRAM timing, and the sequencer clock stays
closed meanwhile (see Sequencer sleep). An abort while an exit
sub-sequence runs lets it finish. An abort when nothing runs is ignored.

A search step has passed from the cycle in which its last rank commits.
An abort taken in that cycle or later, during the drain or the exit
sub-sequence, leaves the committed codes in place with no reload. The exit
sub-sequence runs to its END, which sets the step's kind in the
passed-step record and moves the resume point past the step, and the
sequence then stops.

An abort in a CMD or MRR entry, or in the wait after one of its frames,
is taken by that entry. Once the wait after the entry's last frame has
ended, the next entry may already run, because the spacing beyond the
minimum is not specified (see Frames). An abort that arrives after that
wait and before the next entry's first frame or wait can therefore be
taken by either entry, and ERR_INFO names the entry that took it. The
same holds at the boundary after a search step's last rank, where the
abort may be taken by the search entry or by the entry that runs next.
An abort whose take cycle is
the cycle in which the END of a sequence is taken stops the sequence
with ABORT_FW, and ERR_INFO names the END. A later abort is ignored.

After an abort, STATUS.aborted is set. RESUME restarts the sequence at
the entry after the last search entry that passed (its exit sub-sequence
included), or at the start entry when none has passed, keeping the
passed-step record. The entries that prepare the aborted step (a
training-mode entry, for example) therefore run again before it. A search
step error found once the step has started (PROFILE, NO_WINDOW,
RD_TIMEOUT, STRAY_READ, or an error in its Vref-set run) runs the exit
sub-sequence. An error found before the step starts (ILLEGAL, DEP_UNMET)
does not. SEQ_ERROR is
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
     - an illegal kind, operand source, pattern or position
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
     - reserved, not raised by this release
   * - 10
     - STRAY_READ
     - a read beat arrived with nothing outstanding while a search step
       measured its points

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
   * - controller update while a PHY-update grant or window is in
       progress
     - it waits until ``i_phyupd_ack`` drops
   * - controller update or PHY-update grant during a restore
     - the acknowledge waits for the end of the restore, and no PHY update
       is requested until then
   * - tracking step in the cycle of a PHY-update grant
     - applied in the window that follows
   * - tracking step in the window cycle
     - pending for the next window
   * - commit of a code in the window cycle
     - the commit sets the code and clears its pending step, and the step
       is not applied. A re-measure commit sets the windows only, and the
       code's pending step waits for the next window.
   * - set-point switch with steps pending
     - the steps are discarded, not applied
   * - controller update for the live FSP while training holds a granted
       bus
     - it waits until the sequence has released the bus
   * - controller update while the block's bus request waits for its
       grant
     - acknowledged. No frame is issued while the acknowledge is high.
   * - controller update while a retrain's bus request waits for its
       grant
     - as for a sequence. One for the live FSP is acknowledged and its
       window applies the pending steps to the live codes. The retrain
       saved the live set before it raised its request, so a retrain that
       then fails or is aborted reloads the codes without those steps. No
       frame is issued while the acknowledge is high. One that names
       another FSP is a switch, acknowledged at once, and the retrain is
       aborted (ABORT_FSP) and drops its request when the grant arrives,
       without a frame.
   * - PHY-update grant while a sequence or sub-sequence that started
       after the request holds the bus
     - the window is taken and applies the pending steps to the live codes.
       A code the sequence drives with a trial value keeps the trial value
       on its port until the sequence drops it, and then shows the stepped
       live code.
   * - set-point switch while training holds a granted bus
     - the training is aborted (ABORT_FSP), a wait that is already
       counting runs to its end, the exit sub-sequence runs with the old
       codes, the bus is released, then the switch is acknowledged
   * - set-point switch while the bus request waits for its grant
     - acknowledged at once, the sequence is aborted (ABORT_FSP) and drops
       its request when the grant arrives, without a frame
   * - sequence, retrain or sub-sequence that begins in the cycle in which
       a set-point switch is granted, or later while the switch
       acknowledge is high
     - aborted (ABORT_FSP) as if the switch had found it waiting for its
       grant, and it issues no frame
   * - low-power request during training, a switch or a PHY update
     - it waits until all have ended
   * - START during a low-power acknowledge
     - ignored
   * - ``i_lp_req`` drops during a collapse save
     - the save completes, no acknowledge is given, and the retention flag
       is cleared
   * - APB access, controller update or low-power request during a
       restore
     - PSLVERR and no effect, or waits until the restore is complete
   * - core reset during a SAVE, a write-back or a collapse save
     - the set point keeps all old or all new contents, and a cut
       collapse save leaves the retention flag clear. The live codes are
       kept. The bus of a cut SAVE entry is kept, and it reloads the old
       rows when they remain and its run made a training commit (see
       Reload).
   * - core reset while ``o_trn_req`` is high
     - the bus is kept, the trial codes are dropped after the reset, the
       live FSP's rows are reloaded when the run made a training commit,
       and no exit sub-sequence runs (see Bus kept through a core reset)
   * - core reset during the acknowledge of a switch
     - the acknowledge is kept, and the switch runs again after the reset
       unless the target was already live (see Switch kept through a core
       reset)
   * - core reset while ``o_phyupd_req`` is up
     - the pending steps are forgotten. A request that is not yet
       acknowledged in the first cycle of the reset stays up through the
       reset and after it until its acknowledge. Its window applies
       nothing, and it drops in the third cycle after the grant, or in the
       third cycle after the first cycle out of reset when the acknowledge
       came during the reset.
       A granted request drops in the second cycle of the reset. A window
       whose cycle (the cycle after the grant) is not before the first
       cycle of the reset moves no code. Codes moved by an earlier window
       stay, and they showed while the request was high.
   * - core reset during the acknowledge of a controller update for the
       live FSP
     - the acknowledge drops in the second cycle of the reset. A reset
       that begins in the first acknowledge cycle leaves every code where
       it was.
   * - core reset during a restore
     - the codes go to their reset values and the restore runs again
   * - always-on reset during a SAVE or a collapse save
     - the store writes the rows again after the reset. The SAVE ends with
       the valid bit set, and the collapse save sets the retention flag
       before ``o_lp_ack`` rises.
   * - abort or failed re-measure in the re-measure sub-sequence
     - its remaining entries up to the END run without their read-eye
       entries, then the bus is released
   * - START, RESUME or a retrain while a sequence or sub-sequence runs
     - ignored
   * - START or RESUME in the take cycle of a retrain or of a sub-sequence
       request, or in the cycle before
     - START or RESUME runs. The retrain is forgotten, and the
       sub-sequence request is taken in the cycle after the run's release
       cycle (see Requests that arrive together), or, when a low-power
       request is taken in the same take cycle, once ``i_lp_req`` has been
       seen low (see Low power).
   * - abort during a SAVE entry or the save before a retrain
     - the save completes, then the sequence stops
   * - two steps for one code before a window
     - the same direction leaves one step pending, opposite directions
       cancel and the window leaves the code unchanged
   * - APB write to a locked register or the table
     - PSLVERR, no effect, everything else unaffected
   * - APB access to the table while a sequence runs
     - PSLVERR, no effect
   * - APB write to a configuration register while a sequence runs
     - written at once, used from the end of the sequence
   * - ABORT and a step error in the same sequence
     - the first one decides the cause, the sequence ends once. An ABORT
       that comes after the error, while the exit sub-sequence runs,
       leaves STATUS.aborted clear
