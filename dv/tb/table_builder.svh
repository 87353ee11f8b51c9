// SEQUENCE TABLE BUILDER
class table_builder;
  tbl_entry_t entries[TBL_DEPTH];
  int next_index;
  bit [TBL_DEPTH-1:0] dirty;

  function new();
    dirty = '1;
    clear();
  endfunction

  // An all-zero entry is END. Only entries that change are loaded again.
  function void clear();
    foreach (entries[i]) begin
      if (entries[i] != '0) dirty[i] = 1'b1;
      entries[i] = '0;
    end
    next_index = 0;
  endfunction

  function void place(int index, tbl_entry_t entry);
    entries[index] = entry;
    dirty[index]   = 1'b1;
  endfunction

  function int add(tbl_entry_t entry);
    int index = next_index;
    if (index >= TBL_DEPTH) begin
      tb_log::error("table builder ran out of entries");
      return TBL_DEPTH - 1;
    end
    place(index, entry);
    next_index++;
    return index;
  endfunction

  // ENTRY KINDS
  function tbl_entry_t base(int kind, int rank_mask, int lane_mask);
    tbl_entry_t entry = '0;
    entry.kind = 4'(kind);
    entry.rank_mask = 2'(rank_mask);
    entry.lane_mask = lane_mask_t'(lane_mask);
    entry.cs_ck = 2'b01;
    return entry;
  endfunction

  function int command(int rank_mask, int lane_mask, ca_frame_t frame, int wait_cycles,
                       int operand_source = OP_NONE, ca_frame_t deposit_mask = '0);
    tbl_entry_t entry = base(STEP_CMD, rank_mask, lane_mask);
    entry.frame = frame;
    entry.wait_cyc = 16'(wait_cycles);
    entry.op_src = 3'(operand_source);
    entry.aux = deposit_mask;
    return add(entry);
  endfunction

  function int mode_read(int rank_mask, int lane_mask, int address, int wait_cycles,
                         int destination = MRR_TO_REG);
    tbl_entry_t entry = base(STEP_MRR, rank_mask, lane_mask);
    entry.frame = lp5x_mrr(address);
    entry.wait_cyc = 16'(wait_cycles);
    entry.mrr_dst = 2'(destination);
    return add(entry);
  endfunction

  function int wait_entry(int cycles);
    tbl_entry_t entry = base(STEP_WAIT, 0, 0);
    entry.wait_cyc = 16'(cycles);
    return add(entry);
  endfunction

  function int end_entry();
    return add(base(STEP_END, 0, 0));
  endfunction

  function int read_eye(int rank_mask, int lane_mask, int profile, int bursts, int exit_index,
                        int dependency = 0, int pattern = PAT_RDC, int wait_cycles = 4);
    tbl_entry_t entry = base(STEP_RD_EYE, rank_mask, lane_mask);
    entry.frame = (pattern == PAT_RDC) ? lp5x_rdc() : lp5x_rd(0, 0);
    entry.profile = 2'(profile);
    entry.bursts = 4'(bursts);
    entry.pattern = 4'(pattern);
    entry.dep_mask = DEP_W'(dependency);
    entry.exit_idx = tbl_idx_t'(exit_index);
    entry.wait_cyc = 16'(wait_cycles);
    return add(entry);
  endfunction

  // A search entry of any kind with its frame, pattern and data latency
  function int search(int kind, int rank_mask, int lane_mask, int profile, int bursts,
                      ca_frame_t frame, int pattern, int data_latency, int dependency = 0);
    tbl_entry_t entry = base(kind, rank_mask, lane_mask);
    entry.frame = frame;
    entry.profile = 2'(profile);
    entry.bursts = 4'(bursts);
    entry.pattern = 4'(pattern);
    entry.dep_mask = DEP_W'(dependency);
    entry.data_lat = 6'(data_latency);
    entry.wait_cyc = 16'd4;
    return add(entry);
  endfunction

  // Mode entry, a short wait, the step, END, then its exit sub-sequence.
  // Returns the start entry and the step's entry.
  function int step_flow(int kind, int rank_mask, int lane_mask, int profile, int bursts,
                         int data_latency, logic [15:0] rdc_pattern, logic [8:0] rdc_invert,
                         output int step_index, input int dependency = 0);
    int start = next_index;
    void'(prepare(kind, rank_mask, lane_mask, rdc_pattern, rdc_invert));
    step_index = add_step(kind, rank_mask, lane_mask, profile, bursts, data_latency, dependency);
    void'(end_entry());
    link_exit(step_index, exit_flow(rank_mask, lane_mask, 4, mode_register(kind)));
    return start;
  endfunction

  // Training-mode entry of a step kind
  function int prepare(int kind, int rank_mask, int lane_mask, logic [15:0] rdc_pattern,
                       logic [8:0] rdc_invert, int mrw_wait = 4);
    int first = next_index;
    if (mode_register(kind) == LP5X_MR_TRAINING) begin
      void'(command(
          rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_LO, rdc_pattern[7:0]), mrw_wait
      ));
      void'(command(
          rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_HI, rdc_pattern[15:8]), mrw_wait
      ));
      void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_LO, rdc_invert[7:0]), mrw_wait));
      void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_HI, rdc_invert[8]), mrw_wait));
    end
    void'(command(rank_mask, lane_mask, lp5x_mrw(mode_register(kind), 1), mrw_wait));
    void'(wait_entry(16));
    return first;
  endfunction

  function int add_step(int kind, int rank_mask, int lane_mask, int profile, int bursts,
                        int data_latency, int dependency = 0);
    case (kind)
      STEP_CA_TRAIN:
      return search(
          kind, rank_mask, lane_mask, profile, bursts, '0, PAT_ADDRESS, data_latency, dependency
      );
      STEP_WCK_LVL:
      return search(
          kind,
          rank_mask,
          lane_mask,
          profile,
          bursts,
          lp5x_wck_sync(),
          PAT_FIXED,
          data_latency,
          dependency
      );
      STEP_RD_EYE: return read_eye(rank_mask, lane_mask, profile, bursts, 0, dependency);
      STEP_WR_EYE: begin
        int index = search(
            kind,
            rank_mask,
            lane_mask,
            profile,
            bursts,
            lp5x_rff(),
            PAT_PRBS15,
            data_latency,
            dependency
        );
        entries[index].aux = lp5x_wff();
        return index;
      end
      STEP_RD_LAT:
      return search(
          kind,
          rank_mask,
          lane_mask,
          profile,
          bursts,
          lp5x_rdc(),
          PAT_FIXED,
          data_latency,
          dependency
      );
      default:
      return search(
          kind, rank_mask, lane_mask, profile, bursts, lp5x_rdc(), PAT_RDC, data_latency, dependency
      );
    endcase
  endfunction

  // Vref-set run of a write eye: both write Vref bytes from the trial row
  function int vref_set_flow(int lane_mask, int mrw_wait = 4);
    int first;
    first = command(1, lane_mask, lp5x_mrw(LP5X_MR_WVREF_LO, 0), mrw_wait, OP_TRIAL_WV_LO,
                    LP5X_MRW_OP_MASK);
    void'(command(
        1, lane_mask, lp5x_mrw(LP5X_MR_WVREF_HI, 0), mrw_wait, OP_TRIAL_WV_HI, LP5X_MRW_OP_MASK
    ));
    void'(wait_entry(8));
    void'(end_entry());
    return first;
  endfunction

  // Every step of one set point in the order the DRAM needs them, each
  // depending on the one before. Read latency reads a static pattern
  // (RDC 0xFFFF), the read eye the given RDC pattern. Returns the start
  // entry, the search entries in step-kind order from CA training, and the
  // Vref-set entry.
  function int train_all_flow(int rank_mask, int lane_mask, int profile_of[int], int bursts,
                              int data_latency, logic [15:0] rdc_pattern, logic [8:0] rdc_invert,
                              output int step_index[6], output int vref_set_entry);
    int start = next_index;
    int kinds[6] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE};
    for (int n = 0; n < 6; n++) begin
      logic [15:0] pattern = (kinds[n] == STEP_RD_EYE) ? rdc_pattern : 16'hFFFF;
      logic [ 8:0] invert = (kinds[n] == STEP_RD_EYE) ? rdc_invert : 9'h000;
      void'(prepare(kinds[n], rank_mask, lane_mask, pattern, invert));
      step_index[n] = add_step(
          kinds[n],
          rank_mask,
          lane_mask,
          profile_of[kinds[n]],
          bursts,
          data_latency,
          (n == 0) ? 0 : (1 << (n - 1))
      );
    end
    void'(end_entry());
    for (int n = 0; n < 6; n++) begin
      link_exit(step_index[n], exit_flow(rank_mask, lane_mask, 4, mode_register(kinds[n])));
    end
    vref_set_entry = vref_set_flow(lane_mask);
    return start;
  endfunction

  function void link_exit(int step_index, int exit_index);
    entries[step_index].exit_idx = tbl_idx_t'(exit_index);
  endfunction

  static function int mode_register(int kind);
    case (kind)
      STEP_CA_TRAIN: return LP5X_MR_CBT;
      STEP_WCK_LVL: return LP5X_MR_WCK_LVL;
      default: return LP5X_MR_TRAINING;
    endcase
  endfunction

  // FLOWS
  // Mode-register setup of the RDC pattern, training-mode entry, the read-eye
  // step and END, then the exit sub-sequence. Returns the start entry.
  function int read_eye_flow(int rank_mask, int lane_mask, int profile, int bursts,
                             logic [15:0] rdc_pattern, logic [8:0] rdc_invert, output int eye_index,
                             input int mrw_wait = 4);
    int start;
    int exit_index;
    start = command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_LO, rdc_pattern[7:0]), mrw_wait);
    void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_HI, rdc_pattern[15:8]), mrw_wait));
    void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_LO, rdc_invert[7:0]), mrw_wait));
    void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_HI, rdc_invert[8]), mrw_wait));
    void'(command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_TRAINING, 1), mrw_wait));
    void'(wait_entry(16));
    eye_index = read_eye(rank_mask, lane_mask, profile, bursts, 0);
    void'(end_entry());
    exit_index = exit_flow(rank_mask, lane_mask, mrw_wait);
    entries[eye_index].exit_idx = tbl_idx_t'(exit_index);
    return start;
  endfunction

  // Two read-eye steps on separate lanes that share one exit sub-sequence.
  // The training mode is entered again before the second step, which
  // depends on the read eye having passed.
  function int two_step_flow(int rank_mask, int lanes_first, int lanes_second, int profile,
                             int bursts, logic [15:0] rdc_pattern, logic [8:0] rdc_invert,
                             output int first_eye, output int second_eye, input int mrw_wait = 4);
    int start;
    int all = lanes_first | lanes_second;
    int exit_index;
    start = command(rank_mask, all, lp5x_mrw(LP5X_MR_RDC_PAT_LO, rdc_pattern[7:0]), mrw_wait);
    void'(command(rank_mask, all, lp5x_mrw(LP5X_MR_RDC_PAT_HI, rdc_pattern[15:8]), mrw_wait));
    void'(command(rank_mask, all, lp5x_mrw(LP5X_MR_RDC_INV_LO, rdc_invert[7:0]), mrw_wait));
    void'(command(rank_mask, all, lp5x_mrw(LP5X_MR_RDC_INV_HI, rdc_invert[8]), mrw_wait));
    void'(command(rank_mask, all, lp5x_mrw(LP5X_MR_TRAINING, 1), mrw_wait));
    first_eye = read_eye(rank_mask, lanes_first, profile, bursts, 0);
    void'(command(rank_mask, all, lp5x_mrw(LP5X_MR_TRAINING, 1), mrw_wait));
    void'(wait_entry(16));
    second_eye = read_eye(rank_mask, lanes_second, profile, bursts, 0, 1 << DEP_RD_EYE);
    void'(end_entry());
    exit_index = exit_flow(rank_mask, all, mrw_wait);
    entries[first_eye].exit_idx = tbl_idx_t'(exit_index);
    entries[second_eye].exit_idx = tbl_idx_t'(exit_index);
    return start;
  endfunction

  // Training-mode exit and the committed write Vref of each byte
  function int exit_flow(int rank_mask, int lane_mask, int mrw_wait = 4,
                         int mode = LP5X_MR_TRAINING);
    int first;
    first = command(rank_mask, lane_mask, lp5x_mrw(mode, 0), mrw_wait);
    void'(command(
        rank_mask, lane_mask, lp5x_mrw(LP5X_MR_WVREF_LO, 0), mrw_wait, OP_WVREF_LO, LP5X_MRW_OP_MASK
    ));
    void'(command(
        rank_mask, lane_mask, lp5x_mrw(LP5X_MR_WVREF_HI, 0), mrw_wait, OP_WVREF_HI, LP5X_MRW_OP_MASK
    ));
    void'(wait_entry(8));
    void'(end_entry());
    return first;
  endfunction

  // LOADING
  task load(apb_agent apb, bit only_dirty = 1'b1);
    for (int index = 0; index < TBL_DEPTH; index++) begin
      if (only_dirty && !dirty[index]) continue;
      load_entry(apb, index);
    end
  endtask

  task load_entry(apb_agent apb, int index);
    logic [127:0] bits = entries[index];
    for (int word = 0; word < 4; word++) begin
      apb.write_ok(12'(REG_TABLE_BASE + 16 * index + 4 * word), bits[32*word+:32]);
    end
    dirty[index] = 1'b0;
  endtask
endclass
