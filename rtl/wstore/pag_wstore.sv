// ============================================================================
// pag_wstore.sv : APB register file, configuration and weight banks
// ============================================================================

module pag_wstore
  import pag_pkg::*;
  import pag_wstore_pkg::*;
#(
    parameter bit LATENT   = 1'b1,
    parameter bit RAD_HARD = 1'b1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic          [           2:0]                   rst_tmr_n,
    // register bus
    input  logic                                             psel,
    input  logic                                             penable,
    input  logic                                             pwrite,
    input  logic          [APB_ADDR_W-1:0]                   paddr,
    input  logic          [APB_DATA_W-1:0]                   pwdata,
    input  logic          [    STRB_W-1:0]                   pstrb,
    input  logic          [           2:0]                   pprot,
    output logic          [APB_DATA_W-1:0]                   prdata,
    output logic                                             pready,
    output logic                                             pslverr,
    // configuration
    output hdr_cfg_t                                         wstore_ingest_hdr_cfg,
    input  logic                                             ingest_wstore_hdr_accept,
    input  logic                                             ingest_wstore_frame_open,
    output misc_cfg_t                                        wstore_misc_cfg,
    output logic          [           1:0]                   wstore_mode_bank_error,
    output norm_limits_t  [           1:0]                   wstore_mode_norm_limits,
    input  norm_snap_t                                       mode_wstore_norm_snap,
    // weight slices
    input  wslice_req_t                                      enc_wstore_l1_req,
    output enc_l1_slice_t                                    wstore_enc_l1_slice,
    input  wslice_req_t                                      enc_wstore_l2_req,
    output enc_l2_slice_t                                    wstore_enc_l2_slice,
    input  wslice_req_t                                      dec_wstore_l1_req,
    output dec_l1_slice_t                                    wstore_dec_l1_slice,
    input  wslice_req_t                                      dec_wstore_l2_req,
    output dec_l2_slice_t                                    wstore_dec_l2_slice,
    // sequencer and link status
    input  logic          [           1:0][BANK_COUNT_W-1:0] seq_wstore_bank_count,
    output logic                                             wstore_seq_restart,
    input  logic                                             seq_wstore_restart_busy,
    input  logic          [     OCC_W-1:0]                   link_wstore_occupancy,
    // monitor registers
    output reg_req_t                                         wstore_mon_req,
    input  logic          [APB_DATA_W-1:0]                   mon_wstore_rdata,
    input  logic                                             mon_wstore_err,
    output wstore_evt_t                                      wstore_mon_evt
);

  localparam int W1IndexW = $clog2(W1_WORDS);
  localparam int W2IndexW = $clog2(W2_WORDS);
  localparam int ShiftIndexW = $clog2(SHIFT_WORDS + 1);
  localparam logic [ShiftIndexW-1:0] LimitsOffset = ShiftIndexW'((REG_SH_W_NORM_LIMITS - REG_SH_W_SHIFT_BASE) >> 2);
  localparam logic [APB_DATA_W-1:0] VersionWord = {BLOCK_VERSION, 14'b0, RAD_HARD, LATENT};
  localparam logic [APB_ADDR_W-1:0] WordStep = APB_ADDR_W'(4);

  // address ranges, last word included
  localparam logic [APB_ADDR_W-1:0] CounterLast  = REG_COUNTER_BASE + APB_ADDR_W'(4 * (NUM_COUNTERS - 1));
  localparam logic [APB_ADDR_W-1:0] LogLast = REG_LOG_BASE + APB_ADDR_W'(8 * LOG_ENTRIES - 4);
  localparam logic [APB_ADDR_W-1:0] ShW1Last = REG_ACT_W1_BASE - WordStep;
  localparam logic [APB_ADDR_W-1:0] ActW1Last = REG_SH_W2_BASE - WordStep;
  localparam logic [APB_ADDR_W-1:0] ShW2Last = REG_ACT_W2_BASE - WordStep;
  localparam logic [APB_ADDR_W-1:0] ActW2Last    = REG_ACT_W2_BASE + APB_ADDR_W'(4 * W2_WORDS) - WordStep;

  // bus
  logic                                               port_open_q;
  logic                                               access;
  logic                                               capture;
  logic          [ APB_ADDR_W-1:0]                    setup_addr;
  bus_req_t                                           setup_req;
  bus_req_t                                           request_q;
  logic                                               setup_done_q;
  logic                                               bus_valid;
  logic                                               setup_read;
  logic                                               setup_bank_word;
  logic          [            2:0]                    read_source_d;
  logic          [            2:0]                    read_source_q;
  logic                                               weight_bank;
  logic          [ APB_DATA_W-1:0]                    weight_word;
  logic                                               bank_locked;
  logic                                               access_error;
  logic                                               write_ok;
  logic          [ APB_DATA_W-1:0]                    read_data;
  logic                                               snap_latch;
  logic                                               bank_write;

  // configuration
  logic          [ APB_DATA_W-1:0]                    cfg_bus_rdata;
  logic                                               cfg_setup_roi_invalid;
  frame_cfg_t                                         cfg_hdr_cfg;
  logic                                               cfg_active;
  logic                                               cfg_swap_pending;
  logic                                               cfg_tmr_error;
  logic                                               shadow;

  // banks and CRC passes
  bank_words_t   [  NUM_BANKS-1:0]                    bank_words;
  logic          [  NUM_BANKS-1:0]                    bank_write_en;
  logic          [  NUM_BANKS-1:0][   APB_DATA_W-1:0] bus_read_word;
  logic          [  NUM_BANKS-1:0][   APB_DATA_W-1:0] crc_read_word;
  logic          [  NUM_BANKS-1:0][ BANK_INDEX_W-1:0] crc_index;
  logic          [  NUM_BANKS-1:0][             31:0] crc_result;
  logic          [  NUM_BANKS-1:0]                    bank_tmr_error;
  logic          [  NUM_BANKS-1:0]                    bank_in_error;
  logic          [  NUM_BANKS-1:0]                    crc_tmr_error;
  logic                                               port_tmr_error;

  // latent-norm snapshot
  logic          [ APB_DATA_W-1:0]                    snap_count_word;
  logic          [ APB_DATA_W-1:0]                    snap_sum_word;
  logic          [ APB_DATA_W-1:0]                    snap_frame_word;
  logic                                               snap_tmr_error;

  // weight slices
  wslice_req_t   [SLICE_PORTS-1:0]                    slice_req;
  logic          [SLICE_PORTS-1:0][SLICE_SELECTS-1:0] slice_select_q;
  logic          [SLICE_PORTS-1:0]                    slice_load_q;
  logic                                               select_tmr_error;
  enc_l1_slice_t                                      slice_enc_l1_d;
  enc_l1_slice_t                                      slice_enc_l1_q;
  enc_l2_slice_t                                      slice_enc_l2_d;
  enc_l2_slice_t                                      slice_enc_l2_q;
  dec_l1_slice_t                                      slice_dec_l1_d;
  dec_l1_slice_t                                      slice_dec_l1_q;
  dec_l2_slice_t                                      slice_dec_l2_d;
  dec_l2_slice_t                                      slice_dec_l2_q;

  // ==========================================================================
  // Port open
  // ==========================================================================
  // pready rises on the first edge after the internal reset ends, so the
  // first transfer completes at edge 4 at the earliest.
  pag_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .RAD_HARD   (RAD_HARD)
  ) u_port_open (
      .clk    (clk),
      .rst_n_i(rst_tmr_n),
      .en_i   (1'b1),
      .d_i    (1'b1),
      .q_o    (port_open_q),
      .err_o  (port_tmr_error)
  );

  assign pready     = port_open_q;

  // ==========================================================================
  // Setup phase decode
  // ==========================================================================
  // APB holds paddr, pwrite, pwdata and pstrb from the setup phase on, so the
  // transfer is decoded and registered there and the access phase runs from
  // registers alone. This keeps the bus pins off the bank writes, the CRC
  // passes and the header configuration. Only paddr reaches the banks' bus
  // word muxes, and only the SH_ROI check and the COMMAND bits see pwdata. A
  // transfer waiting for the port to open is captured again in every cycle
  // it waits.
  assign access     = psel && penable && port_open_q;
  assign capture    = psel && !access;
  assign setup_addr = {paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    setup_req.kind        = ACCESS_NONE;
    setup_bank_word       = 1'b0;
    setup_req.active_bank = 1'b0;
    case (setup_addr)
      REG_ID, REG_VERSION, REG_STATUS, REG_BANK_COUNT: setup_req.kind = ACCESS_RO;
      REG_CTRL, REG_IDLE_TIMEOUT, REG_FLUSH_TIMEOUT, REG_WDOG_LIMIT: setup_req.kind = ACCESS_RW;
      REG_COMMAND: setup_req.kind = ACCESS_W1S;
      REG_SH_ROI, REG_SH_CODING, REG_SH_RC_T12, REG_SH_RC_T34, REG_SH_RC_T56, REG_SH_RC_T7:
      setup_req.kind = ACCESS_SHADOW;
      REG_ACT_ROI, REG_ACT_CODING, REG_ACT_RC_T12, REG_ACT_RC_T34, REG_ACT_RC_T56, REG_ACT_RC_T7:
      setup_req.kind = ACCESS_RO;
      REG_SH_W_CRC, REG_ACT_W_CRC: setup_req.kind = ACCESS_RO;
      REG_NORM_SNAP_COUNT, REG_NORM_SNAP_SUM, REG_NORM_SNAP_FRAME: setup_req.kind = ACCESS_RO;
      REG_SH_W_NORM_LIMITS: begin
        setup_req.kind  = ACCESS_BANK;
        setup_bank_word = 1'b1;
      end
      REG_ACT_W_NORM_LIMITS: begin
        setup_req.kind        = ACCESS_RO;
        setup_bank_word       = 1'b1;
        setup_req.active_bank = 1'b1;
      end
      REG_IRQ_STATUS, REG_IRQ_MASK, REG_COUNTER_CLEAR, REG_LOG_STATUS, REG_LOG_CLEAR:
      setup_req.kind = ACCESS_MON;
      default: begin
        if (setup_addr >= REG_SH_W_SHIFT_BASE && setup_addr <= REG_SH_W_SET_ID) begin
          setup_req.kind  = ACCESS_BANK;
          setup_bank_word = 1'b1;
        end else if (setup_addr >= REG_ACT_W_SHIFT_BASE && setup_addr <= REG_ACT_W_SET_ID) begin
          setup_req.kind        = ACCESS_RO;
          setup_bank_word       = 1'b1;
          setup_req.active_bank = 1'b1;
        end else if ((setup_addr >= REG_COUNTER_BASE && setup_addr <= CounterLast) ||
                     (setup_addr >= REG_LOG_BASE && setup_addr <= LogLast)) begin
          setup_req.kind = ACCESS_MON;
        end else if (setup_addr >= REG_SH_W1_BASE && setup_addr <= ActW1Last) begin
          setup_req.kind        = (setup_addr <= ShW1Last) ? ACCESS_BANK : ACCESS_RO;
          setup_bank_word       = 1'b1;
          setup_req.active_bank = (setup_addr > ShW1Last);
        end else if (setup_addr >= REG_SH_W2_BASE && setup_addr <= ActW2Last) begin
          setup_req.kind        = (setup_addr <= ShW2Last) ? ACCESS_BANK : ACCESS_RO;
          setup_bank_word       = 1'b1;
          setup_req.active_bank = (setup_addr > ShW2Last);
        end
      end
    endcase
  end

  // The bank word of the address comes from the address bits alone, so that
  // the window decode above stays off the banks' word muxes. The two small
  // windows lie 0x40 apart, and the index matters only where the decode
  // finds a bank word.
  always_comb begin
    if (setup_addr >= REG_SH_W2_BASE) begin
      setup_req.bank_index = BANK_INDEX_W'(INDEX_W2) + BANK_INDEX_W'(setup_addr[2+:W2IndexW]);
    end else if (setup_addr >= REG_SH_W1_BASE) begin
      setup_req.bank_index = BANK_INDEX_W'(setup_addr[2+:W1IndexW]);
    end else if (setup_addr[2+:ShiftIndexW] == LimitsOffset) begin
      setup_req.bank_index = BANK_INDEX_W'(INDEX_NORM_LIMITS);
    end else begin
      setup_req.bank_index = BANK_INDEX_W'(INDEX_SHIFT) + BANK_INDEX_W'(setup_addr[2+:ShiftIndexW]);
    end
  end

  assign setup_req.write   = pwrite;
  assign setup_req.restart = pwrite && (setup_addr == REG_COMMAND) && pstrb[0] && pwdata[0];
  assign setup_req.swap    = pwrite && (setup_addr == REG_COMMAND) && pstrb[0] && pwdata[1];
  assign setup_req.roi_invalid = pwrite && (setup_addr == REG_SH_ROI) && cfg_setup_roi_invalid;
  assign setup_req.addr  = setup_addr;
  assign setup_req.wdata = pwdata;
  assign setup_req.strb  = pstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (capture) begin
      request_q <= setup_req;
    end
  end

  // The cycle after a capture with the port open is the access phase. Writes
  // and the monitor go by this registered form, so that psel and penable only
  // gate pslverr and prdata at the pins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_done_q <= 1'b0;
    end else begin
      setup_done_q <= capture;
    end
  end

  assign bus_valid        = setup_done_q && port_open_q;

  // Source of the read data, one-hot and registered, so that the access
  // phase only selects between words: monitor, bank word or register
  assign setup_read       = capture && !pwrite && (setup_req.kind != ACCESS_NONE);
  assign read_source_d[0] = setup_read && (setup_req.kind == ACCESS_MON);
  assign read_source_d[1] = setup_read && setup_bank_word;
  assign read_source_d[2] = setup_read && (setup_req.kind != ACCESS_MON) && !setup_bank_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_source_q <= '0;
    end else begin
      read_source_q <= read_source_d;
    end
  end

  // ==========================================================================
  // Access checks
  // ==========================================================================
  // Shadow writes are refused while a swap is pending, so the shadow set that
  // a header taking the swap sees is the one held in the registers.
  assign shadow      = !cfg_active;
  assign bank_locked = (seq_wstore_bank_count[shadow] != '0);

  always_comb begin
    case (request_q.kind)
      ACCESS_RO:     access_error = request_q.write;
      ACCESS_RW:     access_error = 1'b0;
      ACCESS_SHADOW: access_error = request_q.write && (cfg_swap_pending || request_q.roi_invalid);
      ACCESS_W1S:    access_error = 1'b0;
      ACCESS_BANK:   access_error = request_q.write && (cfg_swap_pending || bank_locked);
      ACCESS_MON:    access_error = mon_wstore_err;
      default:       access_error = 1'b1;
    endcase
  end

  assign write_ok = bus_valid && request_q.write && !access_error;
  assign bank_write = write_ok && (request_q.kind == ACCESS_BANK);

  // COMMAND is never refused, and its two bits are decoded in the setup
  // phase, so that the restart output comes from registers alone
  assign wstore_seq_restart = bus_valid && request_q.restart;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  pag_wstore_cfg #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_cfg (
      .clk                      (clk),
      .rst_tmr_n                (rst_tmr_n),
      .bus_cfg_addr             (request_q.addr),
      .bus_cfg_wdata            (request_q.wdata),
      .bus_cfg_strb             (request_q.strb),
      .bus_cfg_write            (write_ok && (request_q.kind inside {ACCESS_RW, ACCESS_SHADOW})),
      .bus_cfg_swap             (bus_valid && request_q.swap),
      .cfg_bus_rdata            (cfg_bus_rdata),
      .bus_cfg_setup_wdata      (pwdata),
      .bus_cfg_setup_strb       (pstrb),
      .cfg_bus_setup_roi_invalid(cfg_setup_roi_invalid),
      .ingest_wstore_hdr_accept (ingest_wstore_hdr_accept),
      .cfg_hdr_cfg              (cfg_hdr_cfg),
      .wstore_misc_cfg          (wstore_misc_cfg),
      .cfg_active               (cfg_active),
      .cfg_swap_pending         (cfg_swap_pending),
      .cfg_tmr_error            (cfg_tmr_error)
  );

  // ==========================================================================
  // Weight banks
  // ==========================================================================
  for (genvar index = 0; index < NUM_BANKS; index++) begin : g_bank
    assign bank_write_en[index] = bank_write && (shadow == 1'(index));

    pag_wstore_bank #(
        .LATENT  (LATENT),
        .RAD_HARD(RAD_HARD)
    ) u_bank (
        .clk                (clk),
        .rst_tmr_n          (rst_tmr_n),
        .bus_bank_write     (bank_write_en[index]),
        .bus_bank_index     (request_q.bank_index),
        .bus_bank_wdata     (request_q.wdata),
        .bus_bank_strb      (request_q.strb),
        .bus_bank_read_index(setup_req.bank_index),
        .bank_bus_read_word (bus_read_word[index]),
        .crc_bank_read_index(crc_index[index]),
        .bank_crc_read_word (crc_read_word[index]),
        .bank_words         (bank_words[index]),
        .bank_tmr_error     (bank_tmr_error[index]),
        .bank_in_error      (bank_in_error[index])
    );

    // LATENT=0 banks hold no weights and read 0 in both CRC registers
    if (LATENT) begin : g_crc
      pag_wstore_crc #(
          .RAD_HARD(RAD_HARD)
      ) u_crc (
          .clk          (clk),
          .rst_tmr_n    (rst_tmr_n),
          .crc_restart  (bank_write_en[index]),
          .crc_word     (crc_read_word[index]),
          .crc_index    (crc_index[index]),
          .crc_result   (crc_result[index]),
          .crc_tmr_error(crc_tmr_error[index])
      );

      assign wstore_mode_norm_limits[index] = '{
              frame_limit: bank_words[index][INDEX_NORM_LIMITS][FRAME_LIMIT_LSB+:NORM_COUNT_W],
              block_limit: bank_words[index][INDEX_NORM_LIMITS][BLOCK_LIMIT_LSB+:NORM_W]
          };

    end else begin : g_no_crc
      assign crc_index[index]               = '0;
      assign crc_result[index]              = '0;
      assign crc_tmr_error[index]           = 1'b0;
      assign wstore_mode_norm_limits[index] = '0;

      logic unused_crc_word;
      assign unused_crc_word = ^crc_read_word[index];
    end
  end

  // Both banks read the word at the bus address in every cycle, and the
  // access phase picks the one of the setup phase's address. The bank is
  // picked then, so a swap taken in the setup phase is seen.
  assign wstore_mode_bank_error = bank_in_error;
  assign weight_bank = request_q.active_bank ? cfg_active : shadow;
  assign weight_word = weight_bank ? bus_read_word[1] : bus_read_word[0];

  // ==========================================================================
  // Latent-norm snapshot
  // ==========================================================================
  // A read of NORM_SNAP_COUNT latches the sum and the frame number that the
  // next two registers return. LATENT=0 builds publish no snapshot, and the
  // three registers read 0.
  assign snap_latch = bus_valid && !request_q.write && (request_q.addr == REG_NORM_SNAP_COUNT);

  if (LATENT) begin : g_snap
    pag_wstore_snap #(
        .RAD_HARD(RAD_HARD)
    ) u_snap (
        .clk                  (clk),
        .rst_tmr_n            (rst_tmr_n),
        .mode_wstore_norm_snap(mode_wstore_norm_snap),
        .bus_snap_latch       (snap_latch),
        .snap_bus_count_word  (snap_count_word),
        .snap_bus_sum_word    (snap_sum_word),
        .snap_bus_frame_word  (snap_frame_word),
        .snap_tmr_error       (snap_tmr_error)
    );

  end else begin : g_no_snap
    assign snap_count_word = '0;
    assign snap_sum_word   = '0;
    assign snap_frame_word = '0;
    assign snap_tmr_error  = 1'b0;

    logic unused_snap;
    assign unused_snap = ^{mode_wstore_norm_snap, snap_latch};
  end

  // ==========================================================================
  // Header capture
  // ==========================================================================
  // With a swap pending a header takes the shadow set, which no write can
  // change before then, so the header reads registers only.
  assign wstore_ingest_hdr_cfg = '{
          cfg: cfg_hdr_cfg,
          bank: cfg_swap_pending ? shadow : cfg_active,
          set_id: bank_words[cfg_swap_pending?shadow : cfg_active][INDEX_SET_ID][SET_ID_W-1:0]
      };

  // ==========================================================================
  // Read data
  // ==========================================================================
  always_comb begin
    case (request_q.addr)
      REG_ID: read_data = BLOCK_ID;
      REG_VERSION: read_data = VersionWord;
      REG_COMMAND: read_data = {30'b0, cfg_swap_pending, seq_wstore_restart_busy};
      REG_STATUS: begin
        read_data        = '0;
        read_data[0]     = cfg_active;
        read_data[1]     = ingest_wstore_frame_open;
        read_data[2]     = seq_wstore_restart_busy;
        read_data[3]     = cfg_swap_pending;
        read_data[5:4]   = bank_in_error;
        read_data[27:16] = link_wstore_occupancy;
      end
      REG_BANK_COUNT: read_data = {20'b0, seq_wstore_bank_count[1], 4'b0, seq_wstore_bank_count[0]};
      REG_SH_W_CRC: read_data = crc_result[shadow];
      REG_ACT_W_CRC: read_data = crc_result[cfg_active];
      REG_NORM_SNAP_COUNT: read_data = snap_count_word;
      REG_NORM_SNAP_SUM: read_data = snap_sum_word;
      REG_NORM_SNAP_FRAME: read_data = snap_frame_word;
      default: read_data = cfg_bus_rdata;
    endcase
  end

  // Monitor registers answer in the access phase
  assign wstore_mon_req = '{
          valid: bus_valid && (request_q.kind == ACCESS_MON),
          write: request_q.write,
          addr: request_q.addr,
          wdata: request_q.wdata,
          strb: request_q.strb
      };

  // Reads fail only on unmapped or monitor addresses, so the write checks
  // (ROI, bank count, swap) stay off the read path. The bus pins do too.
  always_comb begin
    prdata = '0;
    if (port_open_q) begin
      prdata = ({APB_DATA_W{read_source_q[0] && !mon_wstore_err}} & mon_wstore_rdata) |
               ({APB_DATA_W{read_source_q[1]}} & weight_word) |
               ({APB_DATA_W{read_source_q[2]}} & read_data);
    end
  end

  assign pslverr = access && access_error;

  // ==========================================================================
  // Weight slices
  // ==========================================================================
  // A port names its bank and index a cycle before the slice is selected.
  // The request is decoded into a one-hot select and registered, and the
  // next cycle takes the slice through an AND-OR of every slice of both banks
  // into the port's slice register, so the request ports reach no bank mux.
  //
  // W1[j][8r+c] is byte c of the word pair 16j+2r, 16j+2r+1, and the rows
  // W2[2m] and W2[2m+1] are the 16 words from 512+16m on.
  function automatic w1_slice_t w1_slice(input bank_words_t words,
                                         input logic [LINE_IDX_W-1:0] line);
    w1_slice_t slice;
    for (int unit = 0; unit < NUM_HIDDEN; unit++) begin
      slice.weight[unit] = {words[16*unit+2*line+1], words[16*unit+2*line]};
      slice.parity[unit] = ^slice.weight[unit];
    end
    return slice;
  endfunction

  function automatic w2_slice_t w2_slice(input bank_words_t words,
                                         input logic [LINE_IDX_W-1:0] pair);
    w2_slice_t slice;
    for (int row = 0; row < 2; row++) begin
      for (int word = 0; word < NUM_HIDDEN / 4; word++) begin
        slice.weight[row][4*word+:4] = words[INDEX_W2+16*pair+8*row+word];
      end
      for (int group = 0; group < NUM_HIDDEN / 8; group++) begin
        slice.parity[row][group] = ^slice.weight[row][8*group+:8];
      end
    end
    return slice;
  endfunction

  // the shift list s1, s2, s3, t of a bank, entry q at bits 4q+3:4q
  localparam int ShiftEntries = SHIFT_WORDS * SHIFTS_PER_WORD;

  typedef logic [ShiftEntries-1:0][SHIFT_W-1:0] shift_list_t;

  assign slice_req[PORT_ENC_L1] = enc_wstore_l1_req;
  assign slice_req[PORT_ENC_L2] = enc_wstore_l2_req;
  assign slice_req[PORT_DEC_L1] = dec_wstore_l1_req;
  assign slice_req[PORT_DEC_L2] = dec_wstore_l2_req;

  if (LATENT) begin : g_slices
    shift_list_t   [    NUM_BANKS-1:0]                   bank_shifts;
    logic          [    NUM_BANKS-1:0][ShiftEntries-1:0] bank_shift_parity;
    enc_l1_slice_t [SLICE_SELECTS-1:0]                   enc_l1_slices;
    enc_l2_slice_t [SLICE_SELECTS-1:0]                   enc_l2_slices;
    dec_l1_slice_t [SLICE_SELECTS-1:0]                   dec_l1_slices;
    dec_l2_slice_t [SLICE_SELECTS-1:0]                   dec_l2_slices;
    logic          [  SLICE_PORTS-1:0][             1:0] select_err;
    logic                                                unused_shift_pad;

    localparam int EncL1W = $bits(enc_l1_slice_t);
    localparam int EncL2W = $bits(enc_l2_slice_t);
    localparam int DecL1W = $bits(dec_l1_slice_t);
    localparam int DecL2W = $bits(dec_l2_slice_t);

    // ------------------------------------------------------------------------
    // Registered selects
    // ------------------------------------------------------------------------
    // A flipped select bit would load a whole slice of good parity, which no
    // check at the MAC units can see, so the selects are voted like the
    // weights.
    for (genvar port = 0; port < SLICE_PORTS; port++) begin : g_select
      logic [SLICE_SELECTS-1:0] select_d;

      assign select_d = SLICE_SELECTS'(1) << {slice_req[port].bank, slice_req[port].index};

      pag_tmr_reg #(
          .WIDTH      (SLICE_SELECTS),
          .RESET_VALUE('0),
          .RAD_HARD   (RAD_HARD)
      ) u_select (
          .clk    (clk),
          .rst_n_i(rst_tmr_n),
          .en_i   (slice_req[port].valid),
          .d_i    (select_d),
          .q_o    (slice_select_q[port]),
          .err_o  (select_err[port][0])
      );

      pag_tmr_reg #(
          .WIDTH      (1),
          .RESET_VALUE(1'b0),
          .RAD_HARD   (RAD_HARD)
      ) u_load (
          .clk    (clk),
          .rst_n_i(rst_tmr_n),
          .en_i   (1'b1),
          .d_i    (slice_req[port].valid),
          .q_o    (slice_load_q[port]),
          .err_o  (select_err[port][1])
      );
    end

    assign select_tmr_error = |select_err;

    // ------------------------------------------------------------------------
    // Every slice of both banks
    // ------------------------------------------------------------------------
    // Taken from the voted words with parity, ahead of the select, so that
    // the parity trees stay off the select paths
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_slices
      assign bank_shifts[bank] = shift_list_t'(bank_words[bank][INDEX_SHIFT+:SHIFT_WORDS]);

      for (genvar entry = 0; entry < ShiftEntries; entry++) begin : g_shift_parity
        assign bank_shift_parity[bank][entry] = ^bank_shifts[bank][entry];
      end

      for (genvar index = 0; index < SLICE_INDEXES; index++) begin : g_slice
        localparam int Select = SLICE_INDEXES * bank + index;

        w1_slice_t w1;
        w2_slice_t w2;

        assign w1 = w1_slice(bank_words[bank], LINE_IDX_W'(index));
        assign w2 = w2_slice(bank_words[bank], LINE_IDX_W'(index));

        assign enc_l1_slices[Select] = '{
                w1: w1,
                shift: bank_shifts[bank][SHIFT_S1+:NUM_HIDDEN],
                shift_parity: bank_shift_parity[bank][SHIFT_S1+:NUM_HIDDEN]
            };
        assign enc_l2_slices[Select] = '{
                w2: w2,
                shift: bank_shifts[bank][SHIFT_S2+2*index+:2],
                shift_parity: bank_shift_parity[bank][SHIFT_S2+2*index+:2]
            };
        assign dec_l1_slices[Select] = '{
                w2: w2,
                shift: bank_shifts[bank][SHIFT_S3+:NUM_HIDDEN],
                shift_parity: bank_shift_parity[bank][SHIFT_S3+:NUM_HIDDEN]
            };
        assign dec_l2_slices[Select] = '{
                w1: w1,
                shift: bank_shifts[bank][NUM_SHIFTS-1],
                shift_parity: bank_shift_parity[bank][NUM_SHIFTS-1]
            };
      end
    end

    // entries past t are the unused bits 31:4 of SH_W_SHIFT[10]
    assign unused_shift_pad = ^{bank_shifts[0][ShiftEntries-1:NUM_SHIFTS],
                                bank_shifts[1][ShiftEntries-1:NUM_SHIFTS],
                                bank_shift_parity[0][ShiftEntries-1:NUM_SHIFTS],
                                bank_shift_parity[1][ShiftEntries-1:NUM_SHIFTS]};

    // ------------------------------------------------------------------------
    // Selection
    // ------------------------------------------------------------------------
    always_comb begin
      slice_enc_l1_d = '0;
      slice_enc_l2_d = '0;
      slice_dec_l1_d = '0;
      slice_dec_l2_d = '0;
      for (int select = 0; select < SLICE_SELECTS; select++) begin
        slice_enc_l1_d |= enc_l1_slices[select] & {EncL1W{slice_select_q[PORT_ENC_L1][select]}};
        slice_enc_l2_d |= enc_l2_slices[select] & {EncL2W{slice_select_q[PORT_ENC_L2][select]}};
        slice_dec_l1_d |= dec_l1_slices[select] & {DecL1W{slice_select_q[PORT_DEC_L1][select]}};
        slice_dec_l2_d |= dec_l2_slices[select] & {DecL2W{slice_select_q[PORT_DEC_L2][select]}};
      end
    end

    // ------------------------------------------------------------------------
    // Slice registers, one per port
    // ------------------------------------------------------------------------
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_enc_l1_q <= '0;
      end else if (slice_load_q[PORT_ENC_L1]) begin
        slice_enc_l1_q <= slice_enc_l1_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_enc_l2_q <= '0;
      end else if (slice_load_q[PORT_ENC_L2]) begin
        slice_enc_l2_q <= slice_enc_l2_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_dec_l1_q <= '0;
      end else if (slice_load_q[PORT_DEC_L1]) begin
        slice_dec_l1_q <= slice_dec_l1_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_dec_l2_q <= '0;
      end else if (slice_load_q[PORT_DEC_L2]) begin
        slice_dec_l2_q <= slice_dec_l2_d;
      end
    end

  end else begin : g_no_slices
    assign slice_select_q   = '0;
    assign slice_load_q     = '0;
    assign select_tmr_error = 1'b0;
    assign slice_enc_l1_d   = '0;
    assign slice_enc_l2_d   = '0;
    assign slice_dec_l1_d   = '0;
    assign slice_dec_l2_d   = '0;
    assign slice_enc_l1_q   = '0;
    assign slice_enc_l2_q   = '0;
    assign slice_dec_l1_q   = '0;
    assign slice_dec_l2_q   = '0;

    logic unused_slices;
    assign unused_slices = ^{slice_req, slice_select_q, slice_load_q, slice_enc_l1_d,
                             slice_enc_l2_d, slice_dec_l1_d, slice_dec_l2_d};
  end

  assign wstore_enc_l1_slice = slice_enc_l1_q;
  assign wstore_enc_l2_slice = slice_enc_l2_q;
  assign wstore_dec_l1_slice = slice_dec_l1_q;
  assign wstore_dec_l2_slice = slice_dec_l2_q;

  // ==========================================================================
  // Upset events
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wstore_mon_evt <= '0;
    end else begin
      wstore_mon_evt.tmr_error <= port_tmr_error || cfg_tmr_error || (|bank_tmr_error) ||
                                  (|crc_tmr_error) || select_tmr_error || snap_tmr_error;
    end
  end

  // Byte offset and protection attributes are ignored
  logic unused_bus;
  assign unused_bus = ^{paddr[1:0], pprot};

endmodule
