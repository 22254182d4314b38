// ============================================================================
// pag_seq_desc.sv : frame descriptor table and tag state
// ============================================================================

module pag_seq_desc
  import pag_pkg::*;
#(
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                         clk,
    input  logic        [         2:0]                   rst_tmr_n,
    // header accepted
    input  logic                                         ingest_seq_desc_valid,
    input  logic        [   TAG_W-1:0]                   ingest_seq_desc_tag,
    input  frame_desc_t                                  ingest_seq_desc,
    // frame started at the issuing side, frame retired
    input  logic                                         start_valid,
    input  logic        [   TAG_W-1:0]                   start_tag,
    input  logic                                         bcode_seq_frame_done,
    input  logic        [   TAG_W-1:0]                   bcode_seq_frame_done_tag,
    // restart drops every frame not yet started
    input  logic                                         discard,
    output frame_desc_t [NUM_TAGS-1:0]                   seq_core_desc,
    output logic        [NUM_TAGS-1:0]                   tag_busy,
    output logic        [NUM_TAGS-1:0]                   tag_started,
    output logic        [         1:0][BANK_COUNT_W-1:0] seq_wstore_bank_count,
    output logic                                         tmr_error
);

  // ==========================================================================
  // Descriptors
  // ==========================================================================
  logic [NUM_TAGS-1:0] desc_write;
  logic [NUM_TAGS-1:0] desc_error;

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : g_desc
    assign desc_write[tag] = ingest_seq_desc_valid && (ingest_seq_desc_tag == TAG_W'(unsigned'(tag)));

    pag_tmr_reg #(
        .WIDTH      ($bits(frame_desc_t)),
        .RESET_VALUE('0),
        .RAD_HARD   (RAD_HARD)
    ) u_desc (
        .clk    (clk),
        .rst_n_i(rst_tmr_n),
        .en_i   (desc_write[tag]),
        .d_i    (ingest_seq_desc),
        .q_o    (seq_core_desc[tag]),
        .err_o  (desc_error[tag])
    );
  end

  // ==========================================================================
  // Busy and started bits
  // ==========================================================================
  logic [NUM_TAGS-1:0] done_hit;
  logic [NUM_TAGS-1:0] start_hit;
  logic [NUM_TAGS-1:0] busy_d;
  logic [NUM_TAGS-1:0] started_d;
  logic                flags_en;
  logic                flags_error;

  // A header reported in the cycle of the discard belongs to a dropped frame
  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      done_hit[tag] = bcode_seq_frame_done && (bcode_seq_frame_done_tag == TAG_W'(unsigned'(tag)));
      start_hit[tag] = start_valid && (start_tag == TAG_W'(unsigned'(tag)));
      busy_d[tag] = (tag_busy[tag] && !done_hit[tag] && !(discard && !tag_started[tag]))
          || (desc_write[tag] && !discard);
      started_d[tag] = busy_d[tag] && ((tag_started[tag] && !done_hit[tag]) || start_hit[tag]);
    end
  end

  assign flags_en = ingest_seq_desc_valid || start_valid || bcode_seq_frame_done || discard;

  pag_tmr_reg #(
      .WIDTH      (2 * NUM_TAGS),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_flags (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (flags_en),
      .d_i    ({started_d, busy_d}),
      .q_o    ({tag_started, tag_busy}),
      .err_o  (flags_error)
  );

  // ==========================================================================
  // Frames per weight bank
  // ==========================================================================
  always_comb begin
    seq_wstore_bank_count = '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (tag_busy[tag]) begin
        seq_wstore_bank_count[seq_core_desc[tag].hdr.bank] =
            seq_wstore_bank_count[seq_core_desc[tag].hdr.bank] + 1'b1;
      end
    end
  end

  assign tmr_error = (|desc_error) || flags_error;

endmodule
