// ============================================================================
// tb_apb.sv : APB4 master model
// ============================================================================

// Register access tasks are kept as functions of their own, as in tb_top
/* verilator lint_off IMPURE */

module tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [12:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  bit     busy          = 1'b0;
  longint cycle         = 0;
  longint done_cycle    = 0;   // edge that completed the last transfer
  int     transfers     = 0;
  int     wait_states   = 0;   // of the last transfer

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Transfer server
  // --------------------------------------------------------------------------
  // One process drives the bus, so the protocol code exists once
  bit        request_write = 1'b0;
  bit [12:0] request_addr  = '0;
  bit [31:0] request_wdata = '0;
  bit [ 3:0] request_strb  = '0;
  bit [31:0] response_rdata = '0;
  bit        response_err  = 1'b0;
  int        requests      = 0;
  int        responses     = 0;

  // Signals change one time unit after a clock edge, like the source's
  initial begin
    forever begin
      wait (requests > responses);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = request_write;
      paddr   = request_addr;
      pwdata  = request_write ? request_wdata : 32'h0;
      pstrb   = request_write ? request_strb : 4'h0;
      @(posedge clk);
      #1;
      penable = 1'b1;
      wait_states = 0;
      @(posedge clk);
      while (pready !== 1'b1) begin
        wait_states++;
        @(posedge clk);
      end
      response_rdata = prdata;
      response_err   = (pslverr === 1'b1);
      done_cycle     = cycle;
      transfers++;
      #1;
      psel    = 1'b0;
      penable = 1'b0;
      responses++;
    end
  end

  // Returns one time unit after the edge that completes the transfer
  task automatic transfer(input bit write, input bit [12:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    /* verilator no_inline_task */
    if (busy) $fatal(1, "tb_apb: two transfers at once");
    busy          = 1'b1;
    request_write = write;
    request_addr  = addr;
    request_wdata = wdata;
    request_strb  = strb;
    requests++;
    wait (responses == requests);
    rdata = response_rdata;
    err   = response_err;
    busy  = 1'b0;
  endtask

  task automatic write(input bit [12:0] addr, input bit [31:0] data, output bit err,
                       input bit [3:0] strb = 4'hF);
    /* verilator no_inline_task */
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input bit [12:0] addr, output bit [31:0] data, output bit err);
    /* verilator no_inline_task */
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

endmodule
