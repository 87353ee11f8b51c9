// Reference model of the sequencer's command order and outcome.
package seq_ref_pkg;
  import thn_pkg::*;

  localparam int NO_POINT = -1;
  localparam int MRR_DROP = -2;  // the responder never answers

  // One command frame, as the bus should carry it
  typedef struct {
    int                           entry;
    logic [NUM_CHANNELS-1:0]      chans;
    ca_frame_t [NUM_CHANNELS-1:0] frame;
    int                           rank;
    logic [CS_W-1:0]              cs;
    int                           wait_cyc;
    bit                           mrr;
    int                           mrr_lane;
    bit                           in_vset;      // part of a write-eye Vref-set run
    logic [1:0]                   mrr_dst;
    int                           mrr_latency;  // cycles from the frame to the beat, or MRR_DROP
    int                           mrr_timeout;  // read timeout as the frame leaves
    bit                           in_exit;
    bit                           abort_here;   // the test aborts once this frame is seen
    bit                           optional;     // may leave before a late MRR value is found
  } cmd_exp_t;

  // One search step per rank
  typedef struct {
    int         entry;
    int         rank;
    logic [3:0] kind;
    bit         remeasure;
    lane_mask_t lane_mask;
    logic [3:0] bursts;
    logic [3:0] pattern;
    logic [1:0] profile;
  } step_exp_t;

  // What the eye stub and the compare stub do in one step
  typedef struct {
    int         points;
    bit         ok;
    logic [3:0] cause;
    int         pin;
    int         lost_point;    // result never returned
    int         stray_point;   // a stray read is raised during this point
    int         exact_point;   // result exactly rd_timeout cycles after the last burst
    int         abort_point;   // the test aborts after this point has started
    int         done_abort;    // the test aborts this many cycles after a passing result
    bit         abort_switch;
    int         vset_point;    // a write-eye step asks for a Vref-set run before this point
    bit         vset_fail;     // filled in by the model: the Vref-set run stops the step
  } eye_plan_t;

  function automatic eye_plan_t plan_pass(int points);
    eye_plan_t plan;
    plan.points       = points;
    plan.ok           = 1'b1;
    plan.cause        = CAUSE_NONE;
    plan.pin          = 0;
    plan.lost_point   = NO_POINT;
    plan.stray_point  = NO_POINT;
    plan.exact_point  = NO_POINT;
    plan.abort_point  = NO_POINT;
    plan.done_abort   = NO_POINT;
    plan.abort_switch = 1'b0;
    plan.vset_point   = NO_POINT;
    plan.vset_fail    = 1'b0;
    return plan;
  endfunction

  // Scatter the operand bits into the set positions of the mask, lowest first.
  function automatic ca_frame_t deposit(ca_frame_t frame, ca_frame_t mask, vref_t operand);
    ca_frame_t result;
    int        next_bit;
    result   = frame;
    next_bit = 0;
    for (int position = 0; position < CA_FRAME_W; position++) begin
      if (mask[position]) begin
        result[position] = (next_bit < VREF_W) ? operand[next_bit] : 1'b0;
        next_bit++;
      end
    end
    return result;
  endfunction

  class seq_model;
    tbl_entry_t table_copy[TBL_DEPTH];
    vref_t live_wvref[MAX_RANKS][NUM_LANES];
    vref_t trial_wvref[NUM_LANES];
    int num_ranks;
    int rd_timeout;
    int vset_idx[NUM_PROFILES];
    bit live_valid;

    // Knobs, consumed in order
    eye_plan_t eye_plans[$];
    int mrr_latency[$];
    int mrr_timeout[$];  // read timeout of each MRR frame, rd_timeout once empty
    bit lane_latencies;  // every MRR beat takes the fixed latency of its lane
    int lane_latency[NUM_LANES];
    int abort_after_cmd;  // 1-based count of command frames, 0 for none
    int abort_after_save;  // 1-based count of saves, 0 for none
    bit abort_switch;

    // Expectations
    cmd_exp_t cmds[$];
    step_exp_t steps[$];
    eye_plan_t used_plans[$];
    bit failed;
    logic [3:0] cause;
    int err_entry;
    int err_pin;
    logic [DEP_W-1:0] passed;
    bit aborted;
    int resume_entry;  // entry after the last passed search step, or the start entry
    int saves;  // set-point saves asked for, the one before a retrain included
    bit presave;  // the run begins with a save
    int reloads;
    int end_entry;  // the END that ends the run, -1 when a stop ends it
    bit walk_end;  // that END waits until no nudge walk is in progress

    function new(int num_ranks, int rd_timeout);
      this.num_ranks  = num_ranks;
      this.rd_timeout = rd_timeout;
    endfunction

    local function void stop(logic [3:0] why, int entry, int pin, bit by_abort);
      if (failed) return;
      failed    = 1'b1;
      cause     = why;
      err_entry = entry;
      err_pin   = pin;
      if (by_abort) aborted = 1'b1;
    endfunction

    local function bit legal_in_sub(logic [3:0] kind);
      return kind inside {STEP_END, STEP_CMD, STEP_MRR, STEP_WAIT};
    endfunction

    local function bit search_kind(logic [3:0] kind);
      return kind inside {STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE,
                          STEP_WR_EYE};
    endfunction

    // The frames of one CMD or MRR entry for one rank
    local function cmd_exp_t make_cmd(tbl_entry_t entry, int pc, int rank, bit in_exit,
                                      bit in_vset);
      cmd_exp_t cmd;
      cmd.entry      = pc;
      cmd.rank       = rank;
      cmd.cs         = entry.cs_ck;
      cmd.wait_cyc   = entry.wait_cyc;
      cmd.mrr        = entry.kind == STEP_MRR;
      cmd.mrr_dst    = entry.mrr_dst;
      cmd.in_exit    = in_exit;
      cmd.in_vset    = in_vset;
      cmd.abort_here = 1'b0;
      cmd.optional   = 1'b0;
      cmd.mrr_lane   = 0;
      for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
        if (entry.lane_mask[lane]) cmd.mrr_lane = lane;
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        vref_t operand;
        cmd.chans[channel] = entry.lane_mask[2*channel] | entry.lane_mask[2*channel+1];
        case (entry.op_src)
          OP_WVREF_LO:    operand = live_wvref[rank][2*channel];
          OP_WVREF_HI:    operand = live_wvref[rank][2*channel+1];
          OP_TRIAL_WV_LO: operand = trial_wvref[2*channel];
          OP_TRIAL_WV_HI: operand = trial_wvref[2*channel+1];
          default:        operand = '0;
        endcase
        cmd.frame[channel] = (entry.op_src == OP_NONE) ? entry.frame :
            deposit(entry.frame, entry.aux, operand);
      end
      cmd.mrr_latency = 0;
      cmd.mrr_timeout = rd_timeout;
      if (cmd.mrr && mrr_timeout.size() != 0) cmd.mrr_timeout = mrr_timeout.pop_front();
      if (cmd.mrr && lane_latencies) begin
        cmd.mrr_latency = lane_latency[cmd.mrr_lane];
      end else if (cmd.mrr) begin
        cmd.mrr_latency = (mrr_latency.size() != 0) ? mrr_latency.pop_front()
                        : 2 + ($urandom % ((rd_timeout < 20) ? rd_timeout - 1 : 18));
      end
      return cmd;
    endfunction

    // Frames that can leave before an MRR value is found late: the rest of
    // the entry and the CMD and MRR entries after it, up to the first entry
    // that waits for the MRR values. A Vref-set run sends to its rank only.
    local function void late_tail(int pc, int next_rank, bit in_exit, int vset_rank);
      for (int count = 0; count < TBL_DEPTH && pc < TBL_DEPTH; count++, pc++) begin
        tbl_entry_t entry;
        entry = table_copy[pc];
        if (entry.kind == STEP_WAIT) continue;
        if (!(entry.kind inside {STEP_CMD, STEP_MRR}) || entry.op_src > OP_TRIAL_WV_HI) return;
        if (entry.lane_mask == '0) continue;
        for (int rank = (count == 0) ? next_rank : 0; rank < num_ranks; rank++) begin
          cmd_exp_t cmd;
          if (vset_rank >= 0 ? rank != vset_rank : !entry.rank_mask[rank]) continue;
          cmd          = make_cmd(entry, pc, rank, in_exit, vset_rank >= 0);
          cmd.optional = 1'b1;
          cmds.push_back(cmd);
        end
      end
    endfunction

    // A Vref-set run of a write-eye step: its entries go to the step's rank only.
    // Returns 1 when the run stops the step.
    local function bit vset_run(int first, int rank, int search);
      int pc;
      pc = first;
      forever begin
        tbl_entry_t entry;
        entry = table_copy[pc];
        if (entry.kind == STEP_END) return 1'b0;
        if (!legal_in_sub(
                entry.kind
            ) || (entry.kind != STEP_WAIT && entry.op_src > OP_TRIAL_WV_HI)) begin
          stop(CAUSE_ILLEGAL, search, 0, 1'b0);
          return 1'b1;
        end
        if (entry.kind != STEP_WAIT && entry.lane_mask != '0) begin
          cmd_exp_t cmd;
          cmd = make_cmd(entry, pc, rank, 1'b0, 1'b1);
          cmds.push_back(cmd);
          if (cmd.mrr && (cmd.mrr_latency == MRR_DROP || cmd.mrr_latency > cmd.mrr_timeout)) begin
            stop(CAUSE_MRR_TIMEOUT, search, 0, 1'b0);
            late_tail(pc + 1, 0, 1'b0, rank);
            return 1'b1;
          end
        end
        if (pc == TBL_DEPTH - 1) begin
          stop(CAUSE_ILLEGAL, search, 0, 1'b0);
          return 1'b1;
        end
        pc++;
      end
    endfunction

    // Walk the table from start. sub selects a requested sub-sequence, remeasure
    // the re-measure sub-sequence, retrain a retrain run (new or resumed).
    function void run(int start, bit sub, logic [DEP_W-1:0] passed_in, bit aborted_in,
                      int resume_in, bit remeasure = 1'b0, bit retrain = 1'b0);
      int         pc;
      int         search;
      bit         in_exit;
      bit         closing;  // a stopped re-measure sub-sequence runs on to its END
      bit         abort_noted;
      int         frame_count;
      tbl_entry_t entry;

      cmds.delete();
      steps.delete();
      used_plans.delete();
      failed       = 1'b0;
      cause        = CAUSE_NONE;
      err_entry    = 0;
      err_pin      = 0;
      passed       = retrain ? '0 : passed_in;
      aborted      = sub ? aborted_in : 1'b0;
      resume_entry = resume_in;
      pc           = start;
      search       = 0;
      in_exit      = 1'b0;
      closing      = 1'b0;
      abort_noted  = 1'b0;
      frame_count  = 0;
      saves        = 0;
      reloads      = 0;
      end_entry    = -1;
      walk_end     = 1'b0;
      presave      = retrain && live_valid;
      if (presave) begin
        saves++;
        if (saves == abort_after_save) begin
          // The save completes, then the retrain stops before the bus request.
          stop(abort_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW, start, 0, !sub);
          return;
        end
      end

      forever begin
        int here;
        entry = table_copy[pc];
        here  = in_exit ? search : pc;

        // Only the END of the re-measure sub-sequence waits for the nudge
        // walk, whether or not the sub-sequence was stopped before it.
        if (entry.kind == STEP_END) begin
          if (!in_exit) begin
            end_entry = pc;
            walk_end  = sub && remeasure;
            break;
          end
          // The exit of a step that passed records the pass, also when an
          // abort came after the pass, and the run then stops.
          in_exit = 1'b0;
          if (failed) break;
          if (search == TBL_DEPTH - 1) begin
            if (!abort_noted) stop(CAUSE_ILLEGAL, search, 0, 1'b0);
            break;
          end
          passed[table_copy[search].kind-STEP_CA_TRAIN] = 1'b1;
          if (!retrain) resume_entry = search + 1;
          if (abort_noted) break;
          pc = search + 1;
          continue;
        end

        if (in_exit && !legal_in_sub(entry.kind)) begin
          stop(CAUSE_ILLEGAL, here, 0, 1'b0);
          break;
        end
        if (sub && !legal_in_sub(entry.kind) && !(remeasure && entry.kind == STEP_RD_EYE)) begin
          stop(CAUSE_ILLEGAL, here, 0, 1'b0);
          break;
        end

        if (entry.kind inside {STEP_CMD, STEP_MRR}) begin
          logic [NUM_CHANNELS-1:0] chans;
          bit                      timed_out;
          bit                      cut;
          if (entry.op_src > OP_TRIAL_WV_HI) begin
            stop(CAUSE_ILLEGAL, here, 0, 1'b0);
            break;
          end
          for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
            chans[channel] = entry.lane_mask[2*channel] | entry.lane_mask[2*channel+1];
          end
          timed_out = 1'b0;
          cut       = 1'b0;
          for (int rank = 0; rank < num_ranks && chans != '0; rank++) begin
            cmd_exp_t cmd;
            if (!entry.rank_mask[rank]) continue;
            cmd = make_cmd(entry, pc, rank, in_exit, 1'b0);
            frame_count++;
            cmd.abort_here = frame_count == abort_after_cmd;
            cmds.push_back(cmd);
            if (cmd.mrr && (cmd.mrr_latency == MRR_DROP || cmd.mrr_latency > cmd.mrr_timeout)) begin
              stop(CAUSE_MRR_TIMEOUT, here, 0, 1'b0);
              timed_out = 1'b1;
            end
            if (cmd.abort_here) begin
              abort_noted = 1'b1;
              if (!in_exit) begin
                closing = closing || (remeasure && !failed);
                stop(abort_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW, here, 0, !sub);
              end
            end
            if (timed_out) late_tail(pc, rank + 1, in_exit, -1);
            if (timed_out || (abort_noted && !in_exit && !closing)) begin
              cut = 1'b1;
              break;
            end
          end
          if (cut) break;
        end else if (closing && entry.kind == STEP_RD_EYE) begin
          // passed over
        end else if (search_kind(entry.kind)) begin
          bit stopped;
          // CA training takes the address pattern whatever its field. Any
          // other search step needs one of the data patterns.
          if (entry.lane_mask == '0
              || (entry.kind != STEP_CA_TRAIN && entry.pattern > PAT_FIXED)) begin
            stop(CAUSE_ILLEGAL, pc, 0, 1'b0);
            break;
          end
          if (!sub && (entry.dep_mask & ~passed) != '0) begin
            stop(CAUSE_DEP_UNMET, pc, 0, 1'b0);
            break;
          end
          search  = pc;
          stopped = 1'b0;
          for (int rank = 0; rank < num_ranks && !stopped; rank++) begin
            step_exp_t step;
            eye_plan_t plan;
            if (!entry.rank_mask[rank]) continue;
            step.entry     = pc;
            step.rank      = rank;
            step.kind      = entry.kind;
            step.remeasure = sub;
            step.lane_mask = entry.lane_mask;
            step.bursts    = entry.bursts;
            step.pattern   = entry.pattern;
            step.profile   = entry.profile;
            steps.push_back(step);
            plan = (eye_plans.size() != 0) ? eye_plans.pop_front() : plan_pass(2);
            if (entry.kind != STEP_WR_EYE) plan.vset_point = NO_POINT;
            stopped = 1'b1;
            if (plan.vset_point != NO_POINT && plan.vset_point < plan.points && vset_run(
                    vset_idx[entry.profile], rank, pc
                )) begin
              plan.vset_fail = 1'b1;
            end else if (plan.abort_point != NO_POINT && plan.abort_point < plan.points) begin
              stop(plan.abort_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW, pc, 0, !sub);
              abort_noted = 1'b1;
            end else if (plan.stray_point != NO_POINT && plan.stray_point < plan.points) begin
              stop(CAUSE_STRAY_READ, pc, 0, 1'b0);
            end else if (plan.lost_point != NO_POINT && plan.lost_point < plan.points) begin
              stop(CAUSE_RD_TIMEOUT, pc, 0, 1'b0);
            end else if (!plan.ok) begin
              stop(plan.cause, pc, (plan.cause == CAUSE_NO_WINDOW) ? plan.pin : 0, 1'b0);
            end else begin
              stopped = 1'b0;
              // Only on the last rank: the step has passed, and its exit runs.
              if (plan.done_abort != NO_POINT) abort_noted = 1'b1;
            end
            used_plans.push_back(plan);
          end
          if (sub) begin
            // A re-measure has no exit sub-sequence and no reload. When it
            // stops, the entries after it still run up to the END.
            closing = closing || stopped;
          end else begin
            if (stopped) reloads++;
            in_exit = 1'b1;
            pc      = entry.exit_idx;
            continue;
          end
        end else if (entry.kind == STEP_SAVE) begin
          if (in_exit || sub) begin
            stop(CAUSE_ILLEGAL, here, 0, 1'b0);
            break;
          end
          saves++;
          if (saves == abort_after_save) begin
            stop(abort_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW, pc, 0, 1'b1);
            break;
          end
        end else if (entry.kind != STEP_WAIT) begin
          stop(CAUSE_ILLEGAL, here, 0, 1'b0);
          break;
        end

        if (pc == TBL_DEPTH - 1) begin
          stop(CAUSE_ILLEGAL, here, 0, 1'b0);
          break;
        end
        pc++;
      end

      // An abort noted inside an exit sub-sequence ends the run after it.
      if (abort_noted && !failed) begin
        stop(abort_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW, search, 0, !sub);
      end
    endfunction
  endclass

endpackage
