// One live delay code with the windows of its pins and its pending tracking step.
module thn_apply_code
  import thn_pkg::*;
#(
    parameter int PINS_PER_CODE = 1,
    parameter bit TRACK_SHIFT   = 1'b0  // keep the net steps since the windows were written
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_live_rst_n,  // code and windows, held through a core reset
    input logic [5:0] i_guard,

    // Update controls, each a registered copy local to the lane
    input logic i_window,
    input logic i_discard,
    input logic i_load,
    input logic i_commit,     // code and windows
    input logic i_commit_win, // windows only

    // New values
    input code_t                     i_load_code,
    input span_t [PINS_PER_CODE-1:0] i_load_left,
    input span_t [PINS_PER_CODE-1:0] i_load_right,
    input code_t                     i_commit_code,
    input span_t [PINS_PER_CODE-1:0] i_commit_left,
    input span_t [PINS_PER_CODE-1:0] i_commit_right,

    // Tracking step of the code's first pin
    input logic i_trk_hit,
    input logic i_trk_up,
    input logic i_trk_down,

    output code_t                     o_code,
    output code_t                     o_code_nxt,
    output span_t [PINS_PER_CODE-1:0] o_left,
    output span_t [PINS_PER_CODE-1:0] o_right,
    output span_t                     o_shift,
    output logic                      o_pend_up,
    output logic                      o_pend_down,
    output logic                      o_dropped,
    output logic                      o_moved_up,
    output logic                      o_moved_down
);

  localparam int ROOM_W = SPAN_W + 1;

  code_t                     code_r;
  code_t                     code_nxt;
  span_t [PINS_PER_CODE-1:0] left_r;
  span_t [PINS_PER_CODE-1:0] left_nxt;
  span_t [PINS_PER_CODE-1:0] right_r;
  span_t [PINS_PER_CODE-1:0] right_nxt;
  logic                      pend_up_r;
  logic                      pend_up_nxt;
  logic                      pend_down_r;
  logic                      pend_down_nxt;
  logic                      moved_up_r;
  logic                      moved_down_r;

  logic  [PINS_PER_CODE-1:0] up_room;
  logic  [PINS_PER_CODE-1:0] down_room;
  logic  [       ROOM_W-1:0] guard;
  logic                      blocked;
  logic                      step_up;
  logic                      step_down;

  // GUARDED WINDOW
  // Only the edge a step moves toward is checked. A code left inside the
  // guard band by a re-measure must still be able to walk back to the center.
  assign guard = ROOM_W'(i_guard);

  for (genvar pin = 0; pin < PINS_PER_CODE; pin++) begin : g_room
    assign up_room[pin]   = {1'b0, right_r[pin]} > guard;
    assign down_room[pin] = {1'b0, left_r[pin]} > guard;
  end

  // STEP OF THE WINDOW
  assign blocked = i_load || i_commit || i_commit_win;
  assign step_up = i_window && !blocked && pend_up_r && &up_room && code_r != CODE_MAX;
  assign step_down = i_window && !blocked && pend_down_r && &down_room && code_r != '0;
  assign o_dropped = i_window && !blocked && ((pend_up_r && !step_up) || (pend_down_r && !step_down));

  // CODE
  always_comb begin
    if (i_load) begin
      code_nxt = i_load_code;
    end else if (i_commit) begin
      code_nxt = i_commit_code;
    end else if (step_up) begin
      code_nxt = code_r + 1'b1;
    end else if (step_down) begin
      code_nxt = code_r - 1'b1;
    end else begin
      code_nxt = code_r;
    end
  end

  // WINDOWS
  for (genvar pin = 0; pin < PINS_PER_CODE; pin++) begin : g_window
    always_comb begin
      if (i_load) begin
        left_nxt[pin]  = i_load_left[pin];
        right_nxt[pin] = i_load_right[pin];
      end else if (i_commit || i_commit_win) begin
        left_nxt[pin]  = i_commit_left[pin];
        right_nxt[pin] = i_commit_right[pin];
      end else if (step_up) begin
        left_nxt[pin]  = left_r[pin] + 1'b1;
        right_nxt[pin] = right_r[pin] - 1'b1;
      end else if (step_down) begin
        left_nxt[pin]  = left_r[pin] - 1'b1;
        right_nxt[pin] = right_r[pin] + 1'b1;
      end else begin
        left_nxt[pin]  = left_r[pin];
        right_nxt[pin] = right_r[pin];
      end
    end
  end

  // NET STEPS SINCE THE WINDOWS WERE WRITTEN
  // The count stays within -127 to 127 without saturation. A step toward an
  // edge needs a distance above the guard band, and a written distance is at
  // most 127, so neither distance can pass zero.
  if (TRACK_SHIFT) begin : g_shift
    span_t shift_r;
    span_t shift_nxt;

    always_comb begin
      if (i_load || i_commit || i_commit_win) begin
        shift_nxt = '0;
      end else if (step_up) begin
        shift_nxt = shift_r + 1'b1;
      end else if (step_down) begin
        shift_nxt = shift_r - 1'b1;
      end else begin
        shift_nxt = shift_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_live_rst_n) begin
        shift_r <= '0;
      end else if (i_rst_n) begin
        shift_r <= shift_nxt;
      end
    end

    assign o_shift = shift_r;
  end else begin : g_no_shift
    assign o_shift = '0;
  end

  // PENDING STEP
  // A windows-only commit keeps the code, so its pending step stays for the
  // next window. A step against the pending one cancels it, unless the
  // window of the same cycle takes the pending one.
  logic consumed;
  logic reverse;

  assign consumed = i_window && !i_commit_win;
  assign reverse  = !consumed && ((i_trk_up && pend_down_r) || (i_trk_down && pend_up_r));

  always_comb begin
    if (i_load || i_commit || i_discard) begin
      pend_up_nxt   = 1'b0;
      pend_down_nxt = 1'b0;
    end else if (i_trk_hit && reverse) begin
      pend_up_nxt   = 1'b0;
      pend_down_nxt = 1'b0;
    end else if (i_trk_hit && (i_trk_up || i_trk_down)) begin
      pend_up_nxt   = i_trk_up && !i_trk_down;
      pend_down_nxt = i_trk_down && !i_trk_up;
    end else if (consumed) begin
      pend_up_nxt   = 1'b0;
      pend_down_nxt = 1'b0;
    end else begin
      pend_up_nxt   = pend_up_r;
      pend_down_nxt = pend_down_r;
    end
  end

  // REGISTERS
  // The code and its windows hold in every cycle of a core reset, so a
  // step or commit of the reset's first cycle is dropped as well.
  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      code_r  <= '0;
      left_r  <= '0;
      right_r <= '0;
    end else if (i_rst_n) begin
      code_r  <= code_nxt;
      left_r  <= left_nxt;
      right_r <= right_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_up_r    <= 1'b0;
      pend_down_r  <= 1'b0;
      moved_up_r   <= 1'b0;
      moved_down_r <= 1'b0;
    end else begin
      pend_up_r    <= pend_up_nxt;
      pend_down_r  <= pend_down_nxt;
      moved_up_r   <= step_up;
      moved_down_r <= step_down;
    end
  end

  assign o_code       = code_r;
  assign o_code_nxt   = code_nxt;
  assign o_left       = left_r;
  assign o_right      = right_r;
  assign o_pend_up    = pend_up_r;
  assign o_pend_down  = pend_down_r;
  assign o_moved_up   = moved_up_r;
  assign o_moved_down = moved_down_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (TRACK_SHIFT) begin : g_shift_check
    for (genvar pin = 0; pin < PINS_PER_CODE; pin++) begin : g_pin
      span_t written_left;
      span_t written_right;

      assign written_left  = left_r[pin] - o_shift;
      assign written_right = right_r[pin] + o_shift;

      thn_apply_code_written_window :
      assert property (@(posedge i_clk) disable iff (!i_live_rst_n)
          !written_left[SPAN_W-1] && !written_right[SPAN_W-1])
      else $error("thn_apply_code: net step count leaves the written window");
    end
  end

  thn_apply_code_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) !i_rst_n |=> $stable(
      code_r
  ) && $stable(
      left_r
  ) && $stable(
      right_r
  ) && $stable(
      o_shift
  ))
  else $error("thn_apply_code: live code or window changed in a core reset");
`endif

endmodule
