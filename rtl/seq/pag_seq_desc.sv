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
    input  logic                                         end_valid,
    input  logic        [   TAG_W-1:0]                   end_tag,
    input  logic                                         bcode_seq_frame_done,
    input  logic        [   TAG_W-1:0]                   bcode_seq_frame_done_tag,
    // restart drops every frame not yet started, and the sweep after it
    // retires every frame started before it
    input  logic                                         discard,
    input  logic                                         sweep,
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
  // Busy, started and ended bits
  // ==========================================================================
  logic [NUM_TAGS-1:0] done_hit;
  logic [NUM_TAGS-1:0] start_hit;
  logic [NUM_TAGS-1:0] end_hit;
  logic [NUM_TAGS-1:0] retire;
  logic [NUM_TAGS-1:0] busy_d;
  logic [NUM_TAGS-1:0] started_d;
  logic [NUM_TAGS-1:0] ended_d;
  logic [NUM_TAGS-1:0] tag_ended;
  logic                flags_en;
  logic                flags_error;

  // A done pulse retires a tag only once its end record has been issued, so
  // that a pulse left over from a frame that the sweep retired never frees
  // the next frame on the same tag. A header reported in the cycle of the
  // discard belongs to a dropped frame.
  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      done_hit[tag] = bcode_seq_frame_done && (bcode_seq_frame_done_tag == TAG_W'(unsigned'(tag)));
      start_hit[tag] = start_valid && (start_tag == TAG_W'(unsigned'(tag)));
      end_hit[tag] = end_valid && (end_tag == TAG_W'(unsigned'(tag)));
      retire[tag] = (done_hit[tag] && tag_ended[tag]) || (sweep && tag_started[tag]);
      busy_d[tag] = (tag_busy[tag] && !retire[tag] && !(discard && !tag_started[tag]))
          || (desc_write[tag] && !discard);
      started_d[tag] = busy_d[tag] && ((tag_started[tag] && !retire[tag]) || start_hit[tag]);
      ended_d[tag] = started_d[tag] && (tag_ended[tag] || end_hit[tag]);
    end
  end

  assign flags_en = ingest_seq_desc_valid || start_valid || end_valid || bcode_seq_frame_done
      || discard || sweep;

  pag_tmr_reg #(
      .WIDTH      (3 * NUM_TAGS),
      .RESET_VALUE('0),
      .RAD_HARD   (RAD_HARD)
  ) u_flags (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (flags_en),
      .d_i    ({ended_d, started_d, busy_d}),
      .q_o    ({tag_ended, tag_started, tag_busy}),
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
