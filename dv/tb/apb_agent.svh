// APB4 MASTER AND MONITOR
typedef struct {
  bit          write;
  logic [11:0] address;
  logic [31:0] wdata;
  logic [3:0]  strobe;
  logic [31:0] rdata;
  bit          error;
  bit          aborted;      // cut by an APB reset
  int unsigned wait_states;
  time         start_time;   // setup phase
} apb_access_t;

class apb_agent;
  virtual tb_apb_if vif;
  bit in_use;
  int unsigned max_wait_states = 400;
  int unsigned completed;
  // The next access follows in the cycle after a completed one, with no idle
  // cycle. The caller ends the burst with end_burst().
  bit back_to_back;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    vif.presetn = 1'b0;
    idle();
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer. Signals change at the falling edge and are sampled
  // shortly after it, which is the value the rising edge will see.
  task access (inout apb_access_t item);
    wait (!in_use);
    in_use = 1'b1;
    item.aborted = 1'b0;
    item.wait_states = 0;
    @(negedge vif.pclk);
    if (!vif.presetn) begin
      item.aborted = 1'b1;
      in_use = 1'b0;
      return;
    end
    transfer(item);
  endtask

  // A reset of the APB side whose release is followed at once by the setup
  // phase of item, so the access starts in the first cycle out of reset
  task reset_then_access(int cycles, inout apb_access_t item);
    wait (!in_use);
    in_use = 1'b1;
    item.aborted = 1'b0;
    item.wait_states = 0;
    @(negedge vif.pclk);
    vif.presetn = 1'b0;
    repeat (cycles) @(negedge vif.pclk);
    vif.presetn = 1'b1;
    transfer(item);
  endtask

  // Setup phase from this falling edge, then the access phase
  task transfer(inout apb_access_t item);
    item.start_time = $time;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = item.write;
    vif.paddr = item.address;
    vif.pwdata = item.write ? item.wdata : $urandom;
    vif.pstrb = item.write ? item.strobe : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.pclk);
    vif.penable = 1'b1;
    forever begin
      #10;
      if (!vif.presetn) begin
        item.aborted = 1'b1;
        break;
      end
      if (vif.pready === 1'b1) begin
        item.rdata = vif.prdata;
        item.error = vif.pslverr;
        tb_log::check(!$isunknown(vif.pslverr) && (item.write || !$isunknown(vif.prdata)),
                      $sformatf("APB response unknown at 0x%03h", item.address));
        break;
      end
      item.wait_states++;
      if (item.wait_states > max_wait_states) begin
        tb_log::error($sformatf("APB access to 0x%03h never completed", item.address));
        item.aborted = 1'b1;
        break;
      end
      @(negedge vif.pclk);
    end
    if (!back_to_back || item.aborted) begin
      @(negedge vif.pclk);
      idle();
    end
    completed++;
    in_use = 1'b0;
  endtask

  task end_burst();
    back_to_back = 1'b0;
    @(negedge vif.pclk);
    idle();
  endtask

  task write(logic [11:0] address, logic [31:0] data, output bit error,
             input logic [3:0] strobe = 4'hF);
    apb_access_t item;
    item.write   = 1'b1;
    item.address = address;
    item.wdata   = data;
    item.strobe  = strobe;
    access (item);
    error = item.error || item.aborted;
  endtask

  task read(logic [11:0] address, output logic [31:0] data, output bit error);
    apb_access_t item;
    item.write   = 1'b0;
    item.address = address;
    access (item);
    data  = item.rdata;
    error = item.error || item.aborted;
  endtask

  // Accesses that are expected to complete without PSLVERR
  task write_ok(logic [11:0] address, logic [31:0] data, input logic [3:0] strobe = 4'hF);
    bit error;
    write(address, data, error, strobe);
    tb_log::check(!error, $sformatf("APB write 0x%03h = 0x%08h got PSLVERR", address, data));
  endtask

  task read_ok(logic [11:0] address, output logic [31:0] data);
    bit error;
    read(address, data, error);
    tb_log::check(!error, $sformatf("APB read 0x%03h got PSLVERR", address));
  endtask

  task read_expect(logic [11:0] address, logic [31:0] expected, string what,
                   input logic [31:0] mask = '1);
    logic [31:0] data;
    read_ok(address, data);
    tb_log::check((data & mask) === (expected & mask), $sformatf(
                  "%s: read 0x%03h = 0x%08h, expected 0x%08h (mask 0x%08h)",
                  what,
                  address,
                  data,
                  expected,
                  mask
                  ));
  endtask

  // CLOCK AND RESET
  task stop_clock();
    wait (!in_use);
    in_use = 1'b1;
    vif.pclk_enable = 1'b0;
  endtask

  task start_clock();
    vif.pclk_enable = 1'b1;
    in_use = 1'b0;
  endtask

  task reset(int cycles);
    @(negedge vif.pclk);
    vif.presetn = 1'b0;
    repeat (cycles) @(negedge vif.pclk);
    vif.presetn = 1'b1;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(negedge vif.pclk);
  endtask
endclass
