// ============================================================================
// pag_top.sv : Pagosa-AE top level
// ============================================================================

module pag_top
  import pag_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // pixel input
    input  logic [  S_DATA_W-1:0] s_axis_tdata,
    input  logic [  S_USER_W-1:0] s_axis_tuser,
    input  logic                  s_axis_tlast,
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    // coded output
    output logic [    WORD_W-1:0] m_axis_tdata,
    output logic                  m_axis_tlast,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    // register bus
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    // alarm
    output logic                  irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic       rst_sync_n;
  logic [2:0] rst_tmr_n;

  pag_rst_sync #(
      .RAD_HARD(RAD_HARD)
  ) u_rst_sync (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .rst_copy_n_o(rst_tmr_n),
      .rst_n_o     (rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // configuration
  hdr_cfg_t                                           wstore_ingest_hdr_cfg;
  misc_cfg_t                                          wstore_misc_cfg;
  logic           [            1:0]                   wstore_mode_bank_error;
  norm_limits_t   [            1:0]                   wstore_mode_norm_limits;
  norm_snap_t                                         mode_wstore_norm_snap;
  logic                                               ingest_wstore_hdr_accept;
  logic                                               ingest_wstore_frame_open;
  logic                                               wstore_seq_restart;
  logic                                               seq_wstore_restart_busy;
  logic           [            1:0][BANK_COUNT_W-1:0] seq_wstore_bank_count;

  // ingest to sequencer
  logic                                               ingest_seq_desc_valid;
  logic           [      TAG_W-1:0]                   ingest_seq_desc_tag;
  frame_desc_t                                        ingest_seq_desc;
  logic                                               ingest_seq_trunc_valid;
  logic           [      TAG_W-1:0]                   ingest_seq_trunc_tag;
  logic                                               ingest_seq_evt_valid;
  slice_evt_t                                         ingest_seq_evt;
  logic                                               seq_ingest_evt_ready;
  logic           [   NUM_TAGS-1:0]                   seq_ingest_tag_busy;
  logic                                               seq_ingest_hold;
  logic                                               seq_ingest_flush;

  // ingest to line buffer
  logic                                               ingest_blockscan_wr_valid;
  logic                                               ingest_blockscan_wr_half;
  logic           [ LINE_IDX_W-1:0]                   ingest_blockscan_wr_row;
  logic           [   BCOORD_W-1:0]                   ingest_blockscan_wr_col;
  logic           [   LINE_PIX-1:0][       PIX_W-1:0] ingest_blockscan_wr_pix;
  logic                                               ingest_blockscan_slice_done;
  logic                                               ingest_blockscan_slice_half;
  logic           [ NUM_HALVES-1:0][  MAX_BLOCKS-1:0] blockscan_ingest_col_free;

  // block-slot pipeline
  rec_t                                               seq_core_rec;
  frame_desc_t    [   NUM_TAGS-1:0]                   seq_core_desc;
  logic                                               blockscan_mode_line_valid;
  line_t                                              blockscan_mode_line;
  logic                                               blockscan_mode_line_zeroed;
  logic                                               refstore_mode_line_valid;
  line_t                                              refstore_mode_line;
  logic                                               refstore_mode_ded;
  logic                                               refstore_mode_poison;
  wb_t                                                mode_refstore_wb;

  // LATENT path
  latent_line_t                                       mode_latent_line;
  latent_pair_t                                       enc_dec_pair;
  latent_result_t                                     dec_mode_result;
  latent_rec_t                                        dec_mode_rec;
  wslice_req_t                                        enc_wstore_l1_req;
  enc_l1_slice_t                                      wstore_enc_l1_slice;
  wslice_req_t                                        enc_wstore_l2_req;
  enc_l2_slice_t                                      wstore_enc_l2_slice;
  wslice_req_t                                        dec_wstore_l1_req;
  dec_l1_slice_t                                      wstore_dec_l1_slice;
  wslice_req_t                                        dec_wstore_l2_req;
  dec_l2_slice_t                                      wstore_dec_l2_slice;

  // coder and link
  logic                                               bcode_seq_credit;
  logic                                               bcode_seq_frame_done;
  logic           [      TAG_W-1:0]                   bcode_seq_frame_done_tag;
  owe_req_t                                           bcode_seq_owe;
  logic                                               bcode_seq_drained;
  logic                                               bcode_seq_idle;
  logic                                               mode_bcode_hdr_valid;
  sym_hdr_t                                           mode_bcode_hdr;
  logic                                               mode_bcode_line_valid;
  value_line_t                                        mode_bcode_line;
  ob_wr_t                                             bcode_link_wr;
  logic           [      OCC_W-1:0]                   link_bcode_space;
  logic           [      OCC_W-1:0]                   link_core_occupancy;

  // monitor
  reg_req_t                                           wstore_mon_req;
  logic           [ APB_DATA_W-1:0]                   mon_wstore_rdata;
  logic                                               mon_wstore_err;
  logic                                               mon_seq_wdog_restart;
  logic                                               seq_mon_admit;
  logic           [FRAME_NUM_W-1:0]                   ingest_mon_frame_number;
  ingest_evt_t                                        ingest_mon_evt;
  blockscan_evt_t                                     blockscan_mon_evt;
  refstore_evt_t                                      refstore_mon_evt;
  mode_evt_t                                          mode_mon_evt;
  bcode_evt_t                                         bcode_mon_evt;
  link_evt_t                                          link_mon_evt;
  seq_evt_t                                           seq_mon_evt;
  wstore_evt_t                                        wstore_mon_evt;
  log_req_t                                           ingest_mon_log;
  log_req_t                                           blockscan_mon_log;
  log_req_t                                           refstore_mon_log;
  log_req_t                                           link_mon_log;
  log_req_t                                           seq_mon_log;
  log_req_t                                           bcode_mon_log;
  log_req_t                                           mode_mon_log;

  // ==========================================================================
  // Input
  // ==========================================================================
  pag_ingest #(
      .RAD_HARD(RAD_HARD)
  ) u_ingest (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rst_tmr_n                  (rst_tmr_n),
      .s_axis_tdata               (s_axis_tdata),
      .s_axis_tuser               (s_axis_tuser),
      .s_axis_tlast               (s_axis_tlast),
      .s_axis_tvalid              (s_axis_tvalid),
      .s_axis_tready              (s_axis_tready),
      .wstore_ingest_hdr_cfg      (wstore_ingest_hdr_cfg),
      .wstore_ingest_misc_cfg     (wstore_misc_cfg),
      .ingest_wstore_hdr_accept   (ingest_wstore_hdr_accept),
      .ingest_wstore_frame_open   (ingest_wstore_frame_open),
      .ingest_seq_desc_valid      (ingest_seq_desc_valid),
      .ingest_seq_desc_tag        (ingest_seq_desc_tag),
      .ingest_seq_desc            (ingest_seq_desc),
      .ingest_seq_trunc_valid     (ingest_seq_trunc_valid),
      .ingest_seq_trunc_tag       (ingest_seq_trunc_tag),
      .ingest_seq_evt_valid       (ingest_seq_evt_valid),
      .ingest_seq_evt             (ingest_seq_evt),
      .seq_ingest_evt_ready       (seq_ingest_evt_ready),
      .seq_ingest_tag_busy        (seq_ingest_tag_busy),
      .seq_ingest_hold            (seq_ingest_hold),
      .seq_ingest_flush           (seq_ingest_flush),
      .ingest_blockscan_wr_valid  (ingest_blockscan_wr_valid),
      .ingest_blockscan_wr_half   (ingest_blockscan_wr_half),
      .ingest_blockscan_wr_row    (ingest_blockscan_wr_row),
      .ingest_blockscan_wr_col    (ingest_blockscan_wr_col),
      .ingest_blockscan_wr_pix    (ingest_blockscan_wr_pix),
      .ingest_blockscan_slice_done(ingest_blockscan_slice_done),
      .ingest_blockscan_slice_half(ingest_blockscan_slice_half),
      .blockscan_ingest_col_free  (blockscan_ingest_col_free),
      .ingest_mon_evt             (ingest_mon_evt),
      .ingest_mon_log             (ingest_mon_log),
      .ingest_mon_frame_number    (ingest_mon_frame_number)
  );

  pag_blockscan #(
      .RAD_HARD(RAD_HARD)
  ) u_blockscan (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rst_tmr_n                  (rst_tmr_n),
      .ingest_blockscan_wr_valid  (ingest_blockscan_wr_valid),
      .ingest_blockscan_wr_half   (ingest_blockscan_wr_half),
      .ingest_blockscan_wr_row    (ingest_blockscan_wr_row),
      .ingest_blockscan_wr_col    (ingest_blockscan_wr_col),
      .ingest_blockscan_wr_pix    (ingest_blockscan_wr_pix),
      .ingest_blockscan_slice_done(ingest_blockscan_slice_done),
      .ingest_blockscan_slice_half(ingest_blockscan_slice_half),
      .blockscan_ingest_col_free  (blockscan_ingest_col_free),
      .seq_core_rec               (seq_core_rec),
      .seq_blockscan_flush        (seq_ingest_flush),
      .blockscan_mode_line_valid  (blockscan_mode_line_valid),
      .blockscan_mode_line        (blockscan_mode_line),
      .blockscan_mode_line_zeroed (blockscan_mode_line_zeroed),
      .blockscan_mon_evt          (blockscan_mon_evt),
      .blockscan_mon_log          (blockscan_mon_log)
  );

  // ==========================================================================
  // Core
  // ==========================================================================
  pag_seq #(
      .RAD_HARD(RAD_HARD)
  ) u_seq (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_tmr_n               (rst_tmr_n),
      .ingest_seq_desc_valid   (ingest_seq_desc_valid),
      .ingest_seq_desc_tag     (ingest_seq_desc_tag),
      .ingest_seq_desc         (ingest_seq_desc),
      .ingest_seq_trunc_valid  (ingest_seq_trunc_valid),
      .ingest_seq_trunc_tag    (ingest_seq_trunc_tag),
      .ingest_seq_evt_valid    (ingest_seq_evt_valid),
      .ingest_seq_evt          (ingest_seq_evt),
      .seq_ingest_evt_ready    (seq_ingest_evt_ready),
      .seq_ingest_tag_busy     (seq_ingest_tag_busy),
      .seq_ingest_hold         (seq_ingest_hold),
      .seq_ingest_flush        (seq_ingest_flush),
      .seq_core_rec            (seq_core_rec),
      .seq_core_desc           (seq_core_desc),
      .bcode_seq_credit        (bcode_seq_credit),
      .bcode_seq_frame_done    (bcode_seq_frame_done),
      .bcode_seq_frame_done_tag(bcode_seq_frame_done_tag),
      .bcode_seq_owe           (bcode_seq_owe),
      .bcode_seq_drained       (bcode_seq_drained),
      .bcode_seq_idle          (bcode_seq_idle),
      .wstore_seq_restart      (wstore_seq_restart),
      .mon_seq_wdog_restart    (mon_seq_wdog_restart),
      .seq_wstore_restart_busy (seq_wstore_restart_busy),
      .seq_wstore_bank_count   (seq_wstore_bank_count),
      .seq_mon_admit           (seq_mon_admit),
      .seq_mon_evt             (seq_mon_evt),
      .seq_mon_log             (seq_mon_log)
  );

  pag_refstore #(
      .RAD_HARD(RAD_HARD)
  ) u_refstore (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_tmr_n               (rst_tmr_n),
      .seq_core_rec            (seq_core_rec),
      .mode_refstore_wb        (mode_refstore_wb),
      .refstore_mode_line_valid(refstore_mode_line_valid),
      .refstore_mode_line      (refstore_mode_line),
      .refstore_mode_ded       (refstore_mode_ded),
      .refstore_mode_poison    (refstore_mode_poison),
      .refstore_mon_evt        (refstore_mon_evt),
      .refstore_mon_log        (refstore_mon_log)
  );

  pag_mode #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_mode (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .rst_tmr_n                 (rst_tmr_n),
      .seq_core_rec              (seq_core_rec),
      .seq_core_desc             (seq_core_desc),
      .blockscan_mode_line_valid (blockscan_mode_line_valid),
      .blockscan_mode_line       (blockscan_mode_line),
      .blockscan_mode_line_zeroed(blockscan_mode_line_zeroed),
      .refstore_mode_line_valid  (refstore_mode_line_valid),
      .refstore_mode_line        (refstore_mode_line),
      .refstore_mode_ded         (refstore_mode_ded),
      .refstore_mode_poison      (refstore_mode_poison),
      .link_mode_occupancy       (link_core_occupancy),
      .wstore_mode_bank_error    (wstore_mode_bank_error),
      .wstore_mode_norm_limits   (wstore_mode_norm_limits),
      .mode_latent_line          (mode_latent_line),
      .dec_mode_result           (dec_mode_result),
      .dec_mode_rec              (dec_mode_rec),
      .mode_refstore_wb          (mode_refstore_wb),
      .mode_bcode_hdr_valid      (mode_bcode_hdr_valid),
      .mode_bcode_hdr            (mode_bcode_hdr),
      .mode_bcode_line_valid     (mode_bcode_line_valid),
      .mode_bcode_line           (mode_bcode_line),
      .mode_mon_evt              (mode_mon_evt),
      .mode_mon_log              (mode_mon_log),
      .mode_wstore_norm_snap     (mode_wstore_norm_snap)
  );

  // The LATENT=0 build has no MAC arrays, so no weight slice is requested
  if (LATENT) begin : g_latent
    pag_enc u_enc (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .mode_enc_line      (mode_latent_line),
        .enc_wstore_l1_req  (enc_wstore_l1_req),
        .wstore_enc_l1_slice(wstore_enc_l1_slice),
        .enc_wstore_l2_req  (enc_wstore_l2_req),
        .wstore_enc_l2_slice(wstore_enc_l2_slice),
        .enc_dec_pair       (enc_dec_pair)
    );

    pag_dec u_dec (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .mode_dec_line      (mode_latent_line),
        .enc_dec_pair       (enc_dec_pair),
        .dec_wstore_l1_req  (dec_wstore_l1_req),
        .wstore_dec_l1_slice(wstore_dec_l1_slice),
        .dec_wstore_l2_req  (dec_wstore_l2_req),
        .wstore_dec_l2_slice(wstore_dec_l2_slice),
        .dec_mode_result    (dec_mode_result),
        .dec_mode_rec       (dec_mode_rec)
    );
  end else begin : g_no_latent
    assign enc_wstore_l1_req = '0;
    assign enc_wstore_l2_req = '0;
    assign dec_wstore_l1_req = '0;
    assign dec_wstore_l2_req = '0;
    assign enc_dec_pair      = '0;
    assign dec_mode_result   = '0;
    assign dec_mode_rec      = '0;

    logic unused_latent;
    assign unused_latent = ^{mode_latent_line, enc_dec_pair, wstore_enc_l1_slice,
                             wstore_enc_l2_slice, wstore_dec_l1_slice, wstore_dec_l2_slice};
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  pag_bcode #(
      .RAD_HARD(RAD_HARD)
  ) u_bcode (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_tmr_n               (rst_tmr_n),
      .seq_core_rec            (seq_core_rec),
      .seq_core_desc           (seq_core_desc),
      .bcode_seq_credit        (bcode_seq_credit),
      .bcode_seq_frame_done    (bcode_seq_frame_done),
      .bcode_seq_frame_done_tag(bcode_seq_frame_done_tag),
      .bcode_seq_owe           (bcode_seq_owe),
      .bcode_seq_drained       (bcode_seq_drained),
      .bcode_seq_idle          (bcode_seq_idle),
      .mode_bcode_hdr_valid    (mode_bcode_hdr_valid),
      .mode_bcode_hdr          (mode_bcode_hdr),
      .mode_bcode_line_valid   (mode_bcode_line_valid),
      .mode_bcode_line         (mode_bcode_line),
      .bcode_link_wr           (bcode_link_wr),
      .link_bcode_space        (link_bcode_space),
      .bcode_mon_evt           (bcode_mon_evt),
      .bcode_mon_log           (bcode_mon_log)
  );

  pag_link #(
      .RAD_HARD(RAD_HARD)
  ) u_link (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .rst_tmr_n           (rst_tmr_n),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .bcode_link_wr       (bcode_link_wr),
      .link_bcode_space    (link_bcode_space),
      .link_core_occupancy (link_core_occupancy),
      .wstore_link_misc_cfg(wstore_misc_cfg),
      .link_mon_evt        (link_mon_evt),
      .link_mon_log        (link_mon_log)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  pag_wstore #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_wstore (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rst_tmr_n               (rst_tmr_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .wstore_ingest_hdr_cfg   (wstore_ingest_hdr_cfg),
      .ingest_wstore_hdr_accept(ingest_wstore_hdr_accept),
      .ingest_wstore_frame_open(ingest_wstore_frame_open),
      .wstore_misc_cfg         (wstore_misc_cfg),
      .wstore_mode_bank_error  (wstore_mode_bank_error),
      .wstore_mode_norm_limits (wstore_mode_norm_limits),
      .mode_wstore_norm_snap   (mode_wstore_norm_snap),
      .enc_wstore_l1_req       (enc_wstore_l1_req),
      .wstore_enc_l1_slice     (wstore_enc_l1_slice),
      .enc_wstore_l2_req       (enc_wstore_l2_req),
      .wstore_enc_l2_slice     (wstore_enc_l2_slice),
      .dec_wstore_l1_req       (dec_wstore_l1_req),
      .wstore_dec_l1_slice     (wstore_dec_l1_slice),
      .dec_wstore_l2_req       (dec_wstore_l2_req),
      .wstore_dec_l2_slice     (wstore_dec_l2_slice),
      .seq_wstore_bank_count   (seq_wstore_bank_count),
      .wstore_seq_restart      (wstore_seq_restart),
      .seq_wstore_restart_busy (seq_wstore_restart_busy),
      .link_wstore_occupancy   (link_core_occupancy),
      .wstore_mon_req          (wstore_mon_req),
      .mon_wstore_rdata        (mon_wstore_rdata),
      .mon_wstore_err          (mon_wstore_err),
      .wstore_mon_evt          (wstore_mon_evt)
  );

  pag_mon #(
      .RAD_HARD(RAD_HARD)
  ) u_mon (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .rst_tmr_n              (rst_tmr_n),
      .psel                   (psel),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .wstore_mon_req         (wstore_mon_req),
      .mon_wstore_rdata       (mon_wstore_rdata),
      .mon_wstore_err         (mon_wstore_err),
      .wstore_mon_misc_cfg    (wstore_misc_cfg),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .m_axis_tready          (m_axis_tready),
      .seq_mon_admit          (seq_mon_admit),
      .mon_seq_wdog_restart   (mon_seq_wdog_restart),
      .ingest_mon_frame_number(ingest_mon_frame_number),
      .ingest_mon_evt         (ingest_mon_evt),
      .blockscan_mon_evt      (blockscan_mon_evt),
      .refstore_mon_evt       (refstore_mon_evt),
      .mode_mon_evt           (mode_mon_evt),
      .bcode_mon_evt          (bcode_mon_evt),
      .link_mon_evt           (link_mon_evt),
      .seq_mon_evt            (seq_mon_evt),
      .wstore_mon_evt         (wstore_mon_evt),
      .ingest_mon_log         (ingest_mon_log),
      .blockscan_mon_log      (blockscan_mon_log),
      .refstore_mon_log       (refstore_mon_log),
      .link_mon_log           (link_mon_log),
      .seq_mon_log            (seq_mon_log),
      .bcode_mon_log          (bcode_mon_log),
      .mode_mon_log           (mode_mon_log),
      .irq                    (irq)
  );

endmodule
