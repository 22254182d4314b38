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
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [           2:0]                   rst_tmr_n,
    // register bus
    input  logic                                           psel,
    input  logic                                           penable,
    input  logic                                           pwrite,
    input  logic        [APB_ADDR_W-1:0]                   paddr,
    input  logic        [APB_DATA_W-1:0]                   pwdata,
    input  logic        [    STRB_W-1:0]                   pstrb,
    input  logic        [           2:0]                   pprot,
    output logic        [APB_DATA_W-1:0]                   prdata,
    output logic                                           pready,
    output logic                                           pslverr,
    // configuration
    output hdr_cfg_t                                       wstore_ingest_hdr_cfg,
    input  logic                                           ingest_wstore_hdr_accept,
    input  logic                                           ingest_wstore_frame_open,
    output misc_cfg_t                                      wstore_misc_cfg,
    output wbank_t      [           1:0]                   wstore_core_bank,
    output logic        [           1:0]                   wstore_mode_bank_error,
    // sequencer and link status
    input  logic        [           1:0][BANK_COUNT_W-1:0] seq_wstore_bank_count,
    output logic                                           wstore_seq_restart,
    input  logic                                           seq_wstore_restart_busy,
    input  logic        [     OCC_W-1:0]                   link_wstore_occupancy,
    // monitor registers
    output reg_req_t                                       wstore_mon_req,
    input  logic        [APB_DATA_W-1:0]                   mon_wstore_rdata,
    input  logic                                           mon_wstore_err,
    output wstore_evt_t                                    wstore_mon_evt
);

  localparam int NumBanks = 2;
  localparam int WeightIndexW = $clog2(WEIGHT_WORDS);
  localparam logic [APB_DATA_W-1:0] VersionWord = {BLOCK_VERSION, 14'b0, RAD_HARD, LATENT};
  localparam logic [APB_ADDR_W-1:0] MonIrqLast = REG_IRQ_MASK;
  localparam logic [APB_ADDR_W-1:0] MonCounterLast = REG_COUNTER_CLEAR + 12'h004;
  localparam logic [APB_ADDR_W-1:0] MonLogLast = REG_LOG_CLEAR;
  localparam logic [APB_ADDR_W-1:0] ShWeightLast = REG_ACT_WEIGHT_BASE - 12'h004;
  localparam logic [APB_ADDR_W-1:0] ActWeightLast = REG_ACT_WEIGHT_BASE + (REG_ACT_WEIGHT_BASE - REG_SH_WEIGHT_BASE) - 12'h004;

  // bus
  logic                                          port_open_q;
  logic                                          access;
  logic                                          capture;
  logic       [APB_ADDR_W-1:0]                   setup_addr;
  bus_req_t                                      setup_req;
  bus_req_t                                      request_q;
  logic                                          setup_done_q;
  logic                                          bus_valid;
  logic                                          setup_weight;
  logic                                          setup_read;
  logic       [           2:0]                   read_source_d;
  logic       [           2:0]                   read_source_q;
  logic                                          weight_bank;
  logic       [APB_DATA_W-1:0]                   weight_word;
  logic                                          bank_locked;
  logic                                          access_error;
  logic                                          write_ok;
  logic       [APB_DATA_W-1:0]                   read_data;
  logic                                          bank_write;
  logic                                          command_write;

  // configuration
  logic       [APB_DATA_W-1:0]                   cfg_bus_rdata;
  logic                                          cfg_bus_roi_invalid;
  frame_cfg_t                                    cfg_hdr_cfg;
  logic                                          cfg_active;
  logic                                          cfg_swap_pending;
  logic                                          cfg_tmr_error;
  logic                                          shadow;

  // banks and CRC passes
  wbank_t     [  NumBanks-1:0]                   bank;
  logic       [  NumBanks-1:0]                   bank_write_en;
  logic       [  NumBanks-1:0][  APB_DATA_W-1:0] bus_read_word;
  logic       [  NumBanks-1:0][  APB_DATA_W-1:0] crc_read_word;
  logic       [  NumBanks-1:0][BANK_INDEX_W-1:0] crc_index;
  logic       [  NumBanks-1:0][            31:0] crc_result;
  logic       [  NumBanks-1:0]                   bank_tmr_error;
  logic       [  NumBanks-1:0]                   bank_in_error;
  logic       [  NumBanks-1:0]                   crc_tmr_error;
  logic                                          port_tmr_error;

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
  // passes and the header configuration, and only paddr reaches the banks'
  // bus word muxes. A transfer waiting for the port to open is captured again
  // in every cycle it waits.
  assign access     = psel && penable && port_open_q;
  assign capture    = psel && !access;
  assign setup_addr = {paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    setup_req.kind = ACCESS_NONE;
    case (setup_addr)
      REG_ID, REG_VERSION, REG_STATUS, REG_BANK_COUNT: setup_req.kind = ACCESS_RO;
      REG_CTRL, REG_IDLE_TIMEOUT, REG_FLUSH_TIMEOUT, REG_WDOG_LIMIT: setup_req.kind = ACCESS_RW;
      REG_COMMAND: setup_req.kind = ACCESS_W1S;
      REG_SH_ROI, REG_SH_CODING, REG_SH_RC_T12, REG_SH_RC_T34, REG_SH_RC_T56, REG_SH_RC_T7:
      setup_req.kind = ACCESS_SHADOW;
      REG_ACT_ROI, REG_ACT_CODING, REG_ACT_RC_T12, REG_ACT_RC_T34, REG_ACT_RC_T56, REG_ACT_RC_T7:
      setup_req.kind = ACCESS_RO;
      REG_SH_W_SHIFT0, REG_SH_W_SHIFT1, REG_SH_W_DEC_SHIFT, REG_SH_W_SET_ID:
      setup_req.kind = ACCESS_BANK;
      REG_SH_W_CRC, REG_ACT_W_SHIFT0, REG_ACT_W_SHIFT1, REG_ACT_W_DEC_SHIFT, REG_ACT_W_SET_ID,
      REG_ACT_W_CRC:
      setup_req.kind = ACCESS_RO;
      default: begin
        if ((setup_addr >= REG_IRQ_STATUS && setup_addr <= MonIrqLast) ||
            (setup_addr >= REG_COUNTER_BASE && setup_addr <= MonCounterLast) ||
            (setup_addr >= REG_LOG_BASE && setup_addr <= MonLogLast)) begin
          setup_req.kind = ACCESS_MON;
        end else if (setup_addr >= REG_SH_WEIGHT_BASE && setup_addr <= ShWeightLast) begin
          setup_req.kind = ACCESS_BANK;
        end else if (setup_addr >= REG_ACT_WEIGHT_BASE && setup_addr <= ActWeightLast) begin
          setup_req.kind = ACCESS_RO;
        end
      end
    endcase
  end

  // Word index in a bank: 256 weight words, then SHIFT0 to SET_ID
  always_comb begin
    if (setup_addr >= REG_SH_WEIGHT_BASE) begin
      setup_req.bank_index = BANK_INDEX_W'(setup_addr[WeightIndexW+1:2]);
    end else begin
      setup_req.bank_index = BANK_INDEX_W'(WEIGHT_WORDS) + BANK_INDEX_W'(setup_addr[3:2]);
    end
  end

  assign setup_req.write  = pwrite;
  assign setup_req.addr   = setup_addr;
  assign setup_req.wdata  = pwdata;
  assign setup_req.strb   = pstrb;
  assign setup_weight     = (setup_addr >= REG_SH_WEIGHT_BASE) && (setup_addr <= ActWeightLast);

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

  assign bus_valid = setup_done_q && port_open_q;

  // Source of the read data, one-hot and registered, so that the access
  // phase only selects between words: monitor, weight bank or register
  assign setup_read       = capture && !pwrite && (setup_req.kind != ACCESS_NONE);
  assign read_source_d[0] = setup_read && (setup_req.kind == ACCESS_MON);
  assign read_source_d[1] = setup_read && (setup_req.kind != ACCESS_MON) && setup_weight;
  assign read_source_d[2] = setup_read && (setup_req.kind != ACCESS_MON) && !setup_weight;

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
      ACCESS_SHADOW: access_error = request_q.write && (cfg_swap_pending || cfg_bus_roi_invalid);
      ACCESS_W1S:    access_error = 1'b0;
      ACCESS_BANK:   access_error = request_q.write && (cfg_swap_pending || bank_locked);
      ACCESS_MON:    access_error = mon_wstore_err;
      default:       access_error = 1'b1;
    endcase
  end

  assign write_ok = bus_valid && request_q.write && !access_error;
  assign bank_write = write_ok && (request_q.kind == ACCESS_BANK);
  assign command_write = write_ok && (request_q.kind == ACCESS_W1S) && request_q.strb[0];

  assign wstore_seq_restart = command_write && request_q.wdata[0];

  // ==========================================================================
  // Configuration
  // ==========================================================================
  pag_wstore_cfg #(
      .LATENT  (LATENT),
      .RAD_HARD(RAD_HARD)
  ) u_cfg (
      .clk                     (clk),
      .rst_tmr_n               (rst_tmr_n),
      .bus_cfg_addr            (request_q.addr),
      .bus_cfg_wdata           (request_q.wdata),
      .bus_cfg_strb            (request_q.strb),
      .bus_cfg_write           (write_ok && (request_q.kind inside {ACCESS_RW, ACCESS_SHADOW})),
      .bus_cfg_swap            (command_write && request_q.wdata[1]),
      .cfg_bus_rdata           (cfg_bus_rdata),
      .cfg_bus_roi_invalid     (cfg_bus_roi_invalid),
      .ingest_wstore_hdr_accept(ingest_wstore_hdr_accept),
      .cfg_hdr_cfg             (cfg_hdr_cfg),
      .wstore_misc_cfg         (wstore_misc_cfg),
      .cfg_active              (cfg_active),
      .cfg_swap_pending        (cfg_swap_pending),
      .cfg_tmr_error           (cfg_tmr_error)
  );

  // ==========================================================================
  // Weight banks
  // ==========================================================================
  for (genvar index = 0; index < NumBanks; index++) begin : g_bank
    assign bank_write_en[index] = bank_write && (shadow == 1'(index));

    pag_wstore_bank #(
        .RAD_HARD(RAD_HARD)
    ) u_bank (
        .clk                (clk),
        .rst_tmr_n          (rst_tmr_n),
        .bus_bank_write     (bank_write_en[index]),
        .bus_bank_index     (request_q.bank_index),
        .bus_bank_wdata     (request_q.wdata),
        .bus_bank_strb      (request_q.strb),
        .bus_bank_read_index(setup_addr[WeightIndexW+1:2]),
        .bank_bus_read_word (bus_read_word[index]),
        .crc_bank_read_index(crc_index[index]),
        .bank_crc_read_word (crc_read_word[index]),
        .bank               (bank[index]),
        .bank_tmr_error     (bank_tmr_error[index]),
        .bank_in_error      (bank_in_error[index])
    );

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
  end

  // Both banks read the word at the bus address in every cycle, and the
  // access phase picks the one of the setup phase's address. The bank is
  // picked then, so a swap taken in the setup phase is seen.
  assign wstore_core_bank = bank;
  assign wstore_mode_bank_error = bank_in_error;
  assign weight_bank = (request_q.addr >= REG_ACT_WEIGHT_BASE) ? cfg_active : shadow;
  assign weight_word = weight_bank ? bus_read_word[1] : bus_read_word[0];

  // ==========================================================================
  // Header capture
  // ==========================================================================
  // With a swap pending a header takes the shadow set, which no write can
  // change before then, so the header reads registers only.
  assign wstore_ingest_hdr_cfg = '{
          cfg: cfg_hdr_cfg,
          bank: cfg_swap_pending ? shadow : cfg_active,
          set_id: cfg_swap_pending ? bank[shadow].set_id : bank[cfg_active].set_id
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
      REG_SH_W_SHIFT0: read_data = bank[shadow].shift[7:0];
      REG_SH_W_SHIFT1: read_data = bank[shadow].shift[15:8];
      REG_SH_W_DEC_SHIFT: read_data = APB_DATA_W'(bank[shadow].dec_shift);
      REG_SH_W_SET_ID: read_data = APB_DATA_W'(bank[shadow].set_id);
      REG_SH_W_CRC: read_data = crc_result[shadow];
      REG_ACT_W_SHIFT0: read_data = bank[cfg_active].shift[7:0];
      REG_ACT_W_SHIFT1: read_data = bank[cfg_active].shift[15:8];
      REG_ACT_W_DEC_SHIFT: read_data = APB_DATA_W'(bank[cfg_active].dec_shift);
      REG_ACT_W_SET_ID: read_data = APB_DATA_W'(bank[cfg_active].set_id);
      REG_ACT_W_CRC: read_data = crc_result[cfg_active];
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
  // Upset events
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wstore_mon_evt <= '0;
    end else begin
      wstore_mon_evt.tmr_error <= port_tmr_error || cfg_tmr_error || (|bank_tmr_error) ||
                                  (|crc_tmr_error);
    end
  end

  // Byte offset and protection attributes are ignored
  logic unused_bus;
  assign unused_bus = ^{paddr[1:0], pprot};

endmodule
