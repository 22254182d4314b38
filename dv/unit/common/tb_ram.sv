// ============================================================================
// tb_ram.sv : Single-port and two-port RAM wrapper unit test
// ============================================================================

// The harnesses belong to this test alone, so they share its file
/* verilator lint_off DECLFILENAME */
module ram_sp_harness #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 88,
    parameter int OPERATIONS = 3000
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  localparam int AddrWidth = $clog2(DEPTH);

  logic                 enable;
  logic                 write_enable;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] model        [logic [AddrWidth-1:0]];
  logic [    WIDTH-1:0] last_read;

  pag_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .en_i   (enable),
      .we_i   (write_enable),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      value = WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  task automatic fail(input string message);
    errors_o++;
    $error("pag_ram_sp %0dx%0d: %s", DEPTH, WIDTH, message);
  endtask

  // Drive one operation a quarter period after the edge and let it complete
  task automatic operation(input logic op_enable, input logic op_write,
                           input logic [AddrWidth-1:0] op_addr, input logic [WIDTH-1:0] op_data);
    @(posedge clk);
    #1;
    if (rdata !== last_read) begin
      fail($sformatf("read data changed to %h without a read, last read %h", rdata, last_read));
    end
    enable       = op_enable;
    write_enable = op_write;
    addr         = op_addr;
    wdata        = op_data;
    #1;
    if (rdata !== last_read) begin
      fail("read data changed before the clock edge");
    end
    @(posedge clk);
    #1;
    if (op_enable && op_write) begin
      model[op_addr] = op_data;
    end
    if (op_enable && !op_write) begin
      if (!model.exists(op_addr)) begin
        fail("test reads an unwritten address");
      end else if (rdata !== model[op_addr]) begin
        fail($sformatf("read %0d gave %h, expected %h", op_addr, rdata, model[op_addr]));
      end
      last_read = rdata;
    end
    enable       = 1'b0;
    write_enable = 1'b0;
  endtask

  initial begin
    logic [AddrWidth-1:0] address;
    logic [AddrWidth-1:0] written [$];

    done_o       = 1'b0;
    errors_o     = 0;
    enable       = 1'b0;
    write_enable = 1'b0;
    addr         = '0;
    wdata        = '0;
    #1 last_read = rdata;

    // First read sets the reference for the hold checks
    operation(1'b1, 1'b1, '0, random_word());
    written.push_back('0);
    operation(1'b1, 1'b1, AddrWidth'(DEPTH - 1), random_word());
    written.push_back(AddrWidth'(DEPTH - 1));
    @(posedge clk);
    #1;
    enable = 1'b1;
    addr   = '0;
    @(posedge clk);
    #1;
    enable    = 1'b0;
    last_read = rdata;
    if (rdata !== model[0]) begin
      fail("first read of address 0");
    end

    // Random mix of writes, reads, idle cycles and reads with the enable low
    for (int count = 0; count < OPERATIONS; count++) begin
      case ($urandom_range(
          3
      ))
        0: begin
          address = AddrWidth'($urandom_range(DEPTH - 1));
          operation(1'b1, 1'b1, address, random_word());
          written.push_back(address);
        end
        1: operation(1'b1, 1'b0, written[$urandom_range(written.size()-1)], random_word());
        2: operation(1'b0, 1'b0, AddrWidth'($urandom_range(DEPTH - 1)), random_word());
        default: begin
          // Write to the address last read: read data must hold
          operation(1'b1, 1'b0, written[$urandom_range(written.size()-1)], '0);
          operation(1'b1, 1'b1, addr, random_word());
          operation(1'b0, 1'b1, addr, random_word());
        end
      endcase
    end

    // Back-door access through the behavioral array
`ifndef PAG_SRAM_MACROS
    address = AddrWidth'($urandom_range(DEPTH - 1));
    operation(1'b1, 1'b1, address, random_word());
    if (u_ram.mem[address] !== model[address]) begin
      fail("back-door read differs from the written word");
    end
    model[address] = random_word();
    u_ram.mem[address] = model[address];
    operation(1'b1, 1'b0, address, '0);
`endif

    done_o = 1'b1;
  end

endmodule

module ram_tp_harness #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 88,
    parameter int OPERATIONS = 3000
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  localparam int AddrWidth = $clog2(DEPTH);

  logic                 write_enable;
  logic [AddrWidth-1:0] write_addr;
  logic [    WIDTH-1:0] wdata;
  logic                 read_enable;
  logic [AddrWidth-1:0] read_addr;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] model        [logic [AddrWidth-1:0]];
  logic [    WIDTH-1:0] last_read;

  pag_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (write_enable),
      .waddr_i(write_addr),
      .wdata_i(wdata),
      .re_i   (read_enable),
      .raddr_i(read_addr),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      value = WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  task automatic fail(input string message);
    errors_o++;
    $error("pag_ram_tp %0dx%0d: %s", DEPTH, WIDTH, message);
  endtask

  // One cycle with any mix of a write and a read
  task automatic cycle(input logic do_write, input logic [AddrWidth-1:0] to_addr,
                       input logic [WIDTH-1:0] data, input logic do_read,
                       input logic [AddrWidth-1:0] from_addr);
    logic [WIDTH-1:0] expected;
    @(posedge clk);
    #1;
    if (rdata !== last_read) begin
      fail($sformatf("read data changed to %h without a read, last read %h", rdata, last_read));
    end
    write_enable = do_write;
    write_addr   = to_addr;
    wdata        = data;
    read_enable  = do_read;
    read_addr    = from_addr;
    #1;
    if (rdata !== last_read) begin
      fail("read data changed before the clock edge");
    end
    if (do_read) begin
      if (!model.exists(from_addr)) begin
        fail("test reads an unwritten address");
      end
      expected = model[from_addr];
    end
    @(posedge clk);
    #1;
    if (do_write) begin
      model[to_addr] = data;
    end
    if (do_read) begin
      if (rdata !== expected) begin
        fail($sformatf("read %0d gave %h, expected %h", from_addr, rdata, expected));
      end
      last_read = rdata;
    end
    write_enable = 1'b0;
    read_enable  = 1'b0;
  endtask

  initial begin
    logic [AddrWidth-1:0] address;
    logic [AddrWidth-1:0] other;
    logic                 do_write;
    logic                 do_read;
    logic [AddrWidth-1:0] written  [$];

    done_o       = 1'b0;
    errors_o     = 0;
    write_enable = 1'b0;
    write_addr   = '0;
    wdata        = '0;
    read_enable  = 1'b0;
    read_addr    = '0;
    #1 last_read = rdata;

    // Fill both ends, then a first read for the hold checks
    @(posedge clk);
    #1;
    write_enable = 1'b1;
    write_addr   = '0;
    wdata        = random_word();
    model[0]     = wdata;
    @(posedge clk);
    #1;
    write_addr = AddrWidth'(DEPTH - 1);
    wdata = random_word();
    model[AddrWidth'(DEPTH-1)] = wdata;
    @(posedge clk);
    #1;
    write_enable = 1'b0;
    read_enable  = 1'b1;
    read_addr    = AddrWidth'(DEPTH - 1);
    @(posedge clk);
    #1;
    read_enable = 1'b0;
    last_read   = rdata;
    if (rdata !== model[AddrWidth'(DEPTH-1)]) begin
      fail("first read of the last address");
    end
    written.push_back('0);
    written.push_back(AddrWidth'(DEPTH - 1));

    // Random writes and reads on both ports, never to one address at once
    for (int count = 0; count < OPERATIONS; count++) begin
      address = AddrWidth'($urandom_range(DEPTH - 1));
      other   = written[$urandom_range(written.size()-1)];
      if (address == other) begin
        cycle(1'b0, address, random_word(), 1'b1, other);
      end else begin
        do_write = 1'($urandom_range(1));
        do_read  = 1'($urandom_range(1));
        cycle(do_write, address, random_word(), do_read, other);
        if (do_write && !(address inside {written})) begin
          written.push_back(address);
        end
      end
    end

    // Collision and back door of the behavioral model
`ifndef PAG_SRAM_MACROS
    address = written[$urandom_range(written.size()-1)];
    cycle(1'b1, address, random_word(), 1'b1, address);
    cycle(1'b0, address, '0, 1'b1, address);
    if (u_ram.mem[address] !== model[address]) begin
      fail("back-door read differs from the written word");
    end
    model[address] = random_word();
    u_ram.mem[address] = model[address];
    cycle(1'b0, address, '0, 1'b1, address);
`endif

    done_o = 1'b1;
  end

endmodule

module tb_ram;

  localparam string Name = "tb_ram";
  localparam realtime ClockPeriod = 15.625ns;
  localparam int WatchdogCycles = 50_000;

  logic clk;
  logic [2:0] done;
  int errors[3];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = !clk;

  ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(88)
  ) u_sp4096x88 (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  ram_tp_harness #(
      .DEPTH(512),
      .WIDTH(88)
  ) u_tp512x88 (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  ram_tp_harness #(
      .DEPTH(512),
      .WIDTH(39)
  ) u_tp512x39 (
      .clk     (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s", Name);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

  initial begin
    wait (&done);
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $display("FAIL %s", Name);
      $fatal(1, "%0d checks failed", errors[0] + errors[1] + errors[2]);
    end
    $display("PASS %s", Name);
    $finish;
  end

endmodule
