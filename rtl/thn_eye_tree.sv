// Registered minimum or maximum tree, one compare level per stage.
module thn_eye_tree #(
    parameter int WIDTH = 6,
    parameter int COUNT = 9,
    parameter bit TAKE_MAX = 1'b0,
    parameter int INDEX_W = $clog2(COUNT)
) (
    input  logic                          i_clk,
    input  logic [  COUNT-1:0][WIDTH-1:0] i_values,
    output logic [  WIDTH-1:0]            o_value,
    output logic [INDEX_W-1:0]            o_index    // lowest slot holding o_value
);

  localparam int LEVELS = $clog2(COUNT);

  typedef logic [INDEX_W-1:0] index_t;

  // Stage k holds ceil(COUNT / 2^k) values. The tree has no reset, because its
  // owner waits LEVELS cycles after the inputs settle before it reads o_value.
  function automatic int stage_size(int level);
    return (COUNT + (1 << level) - 1) >>> level;
  endfunction

  for (genvar level = 0; level <= LEVELS; level++) begin : g_stage
    localparam int SIZE = stage_size(level);

    logic   [SIZE-1:0][WIDTH-1:0] value;
    index_t [SIZE-1:0]            index;

    if (level == 0) begin : g_input
      assign value = i_values;
      for (genvar slot = 0; slot < SIZE; slot++) begin : g_slot
        assign index[slot] = index_t'(slot);
      end
    end else begin : g_compare
      localparam int PREV = stage_size(level - 1);

      for (genvar slot = 0; slot < SIZE; slot++) begin : g_slot
        if (2 * slot + 1 < PREV) begin : g_pair
          logic [WIDTH-1:0] low;
          logic [WIDTH-1:0] high;
          logic             pick_high;

          assign low       = g_stage[level-1].value[2*slot];
          assign high      = g_stage[level-1].value[2*slot+1];
          assign pick_high = TAKE_MAX ? (high > low) : (high < low);

          always_ff @(posedge i_clk) begin
            value[slot] <= pick_high ? high : low;
            index[slot] <= pick_high ? g_stage[level-1].index[2*slot+1] :
                g_stage[level-1].index[2*slot];
          end
        end else begin : g_pass
          always_ff @(posedge i_clk) begin
            value[slot] <= g_stage[level-1].value[2*slot];
            index[slot] <= g_stage[level-1].index[2*slot];
          end
        end
      end
    end
  end

  assign o_value = g_stage[LEVELS].value[0];
  assign o_index = g_stage[LEVELS].index[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic   [WIDTH-1:0] expected;
  index_t             expected_index;

  always_comb begin
    expected       = i_values[0];
    expected_index = '0;
    for (int slot = 1; slot < COUNT; slot++) begin
      if (TAKE_MAX ? (i_values[slot] > expected) : (i_values[slot] < expected)) begin
        expected       = i_values[slot];
        expected_index = index_t'(slot);
      end
    end
  end

  thn_eye_tree_settled :
  assert property (@(posedge i_clk) $stable(
      i_values
  ) [* LEVELS] |-> o_value == expected && o_index == expected_index)
  else $error("thn_eye_tree: output differs from its settled inputs");
`endif

endmodule
