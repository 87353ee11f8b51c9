// APB4 pins of the testbench.
interface tb_apb_if;
  logic        pclk;
  logic        pclk_enable = 1'b1;  // testbench control, not a pin
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface
