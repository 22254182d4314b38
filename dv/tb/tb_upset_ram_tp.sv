// ============================================================================
// tb_upset_ram_tp.sv : upset injector for a two-port RAM
// ============================================================================

module tb_upset_ram_tp #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 88
) (
    input logic                     clk,
    input logic                     we_i,
    input logic [$clog2(DEPTH)-1:0] waddr_i
);

  import tb_upset_pkg::*;

`ifndef PAG_SRAM_MACROS

  int site;
  bit written[DEPTH];
  int written_words[$];

  initial site = register_site($sformatf("%m"), SITE_RAM, WIDTH, 1, DEPTH);

  // Words written since the last scrub
  always @(posedge clk) begin
    if (we_i === 1'b1 && !$isunknown(waddr_i)) begin
      if (!written[waddr_i]) begin
        written[waddr_i] = 1'b1;
        written_words.push_back(int'(waddr_i));
      end
    end
  end

  always @(scrub) begin
    for (int address = 0; address < DEPTH; address++) begin
      pag_ram_tp.mem[address] = '0;
      written[address] = 1'b0;
    end
    written_words.delete();
  end

  always @(strike) begin
    if (strike_site == site) begin
      int     address;
      int     choice;
      longint pick;
      pick       = strike_pick;
      live_words = written_words.size();
      if (live_words > 0) begin
        choice  = int'(pick % longint'(live_words));
        address = written_words[choice];
      end else begin
        address = int'(pick % longint'(DEPTH));
      end
      pag_ram_tp.mem[address][strike_bit] = ~pag_ram_tp.mem[address][strike_bit];
      struck_word = address;
      strikes++;
    end
  end

`endif

endmodule
