// ============================================================================
// tb_tests_slice.svh : weight slice parity at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// Slice registers
// ----------------------------------------------------------------------------
localparam int SLICE_ENC_L1 = 0;
localparam int SLICE_ENC_L2 = 1;
localparam int SLICE_DEC_L1 = 2;
localparam int SLICE_DEC_L2 = 3;
localparam int SLICE_KINDS  = 4;

localparam string SLICE_REGISTER_NAMES[SLICE_KINDS] = '{
    "u_wstore.slice_enc_l1_q", "u_wstore.slice_enc_l2_q", "u_wstore.slice_dec_l1_q",
    "u_wstore.slice_dec_l2_q"};

// Cycle after admission A in which the slice of line or pair `index` is read
// from its register. The register loads at the edge that starts this cycle.
function automatic int slice_use_offset(input int kind, input int index);
  case (kind)
    SLICE_ENC_L1: return pag_pkg::LAT_ENC_IN + 1 + index;
    SLICE_ENC_L2: return pag_pkg::LAT_HIDDEN + index;
    SLICE_DEC_L1: return pag_pkg::LAT_LATENTS + 1 + index;
    default:      return pag_pkg::LAT_DEC_HIDDEN + index;
  endcase
endfunction

function automatic int slice_width(input int kind);
  /* verilator no_inline_task */
  case (kind)
    SLICE_ENC_L1: return $bits(pag_pkg::enc_l1_slice_t);
    SLICE_ENC_L2: return $bits(pag_pkg::enc_l2_slice_t);
    SLICE_DEC_L1: return $bits(pag_pkg::dec_l1_slice_t);
    default:      return $bits(pag_pkg::dec_l2_slice_t);
  endcase
endfunction

// The slice registers exist in the LATENT build only. Both branches declare
// the same block, so that the calls elaborate in either build.
if (LATENT) begin : g_slice_flip
  task automatic flip(input int kind, input int bit_index);
    case (kind)
      SLICE_ENC_L1:
      u_dut.u_wstore.slice_enc_l1_q[bit_index] = ~u_dut.u_wstore.slice_enc_l1_q[bit_index];
      SLICE_ENC_L2:
      u_dut.u_wstore.slice_enc_l2_q[bit_index] = ~u_dut.u_wstore.slice_enc_l2_q[bit_index];
      SLICE_DEC_L1:
      u_dut.u_wstore.slice_dec_l1_q[bit_index] = ~u_dut.u_wstore.slice_dec_l1_q[bit_index];
      default:
      u_dut.u_wstore.slice_dec_l2_q[bit_index] = ~u_dut.u_wstore.slice_dec_l2_q[bit_index];
    endcase
  endtask
end else begin : g_slice_flip
  task automatic flip(input int kind, input int bit_index);
    fail("the LATENT=0 build has no weight slice registers");
  endtask
end

// ----------------------------------------------------------------------------
// Deposits at the cycle of use
// ----------------------------------------------------------------------------
// A deposit names a block by frame number, block row and column, and the
// slice by kind and index. The admission record of the block sets the cycle
// of use, and the bit is flipped just after the edge at which the register
// loaded that slice.
typedef struct {
  int     frame_number;
  int     brow;
  int     bcol;
  int     kind;
  int     index;
  int     bit_index;
  longint due;
  bit     done;
} slice_deposit_t;

slice_deposit_t slice_plan[$];
bit             slice_watch     = 1'b0;
longint         slice_now       = 0;
int             slice_flips     = 0;
int             slice_notes     = 0;
bit             slice_noted[int];

function automatic int slice_block_key(input int frame_number, input int brow, input int bcol);
  /* verilator no_inline_task */
  return 1024 * frame_number + 32 * brow + bcol;
endfunction

// Values sampled at an edge belong to the cycle that the edge ends
always @(posedge clk) begin
  if (slice_watch && u_dut.seq_core_rec.valid === 1'b1 && u_dut.seq_core_rec.kind == pag_pkg::REC_BLOCK) begin
    int frame_number;
    frame_number = int'(u_dut.seq_core_desc[u_dut.seq_core_rec.tag].frame_number);
    foreach (slice_plan[i]) begin
      if (!slice_plan[i].done && slice_plan[i].due < 0 && slice_plan[i].frame_number == frame_number &&
          slice_plan[i].brow == int'(u_dut.seq_core_rec.brow) && slice_plan[i].bcol == int'(u_dut.seq_core_rec.bcol))
        slice_plan[i].due = slice_now + longint'(slice_use_offset(slice_plan[i].kind, slice_plan[i].index));
    end
  end
  slice_now++;
end

always @(posedge clk) begin
  #1;
  foreach (slice_plan[i]) begin
    if (!slice_plan[i].done && slice_plan[i].due == slice_now) begin
      int key;
      g_slice_flip.flip(slice_plan[i].kind, slice_plan[i].bit_index);
      slice_plan[i].done = 1'b1;
      slice_flips++;
      key = slice_block_key(slice_plan[i].frame_number, slice_plan[i].brow, slice_plan[i].bcol);
      if (!slice_noted.exists(key)) begin
        pm_note_latent_veto(slice_plan[i].frame_number, slice_plan[i].brow, slice_plan[i].bcol);
        slice_noted[key] = 1'b1;
        slice_notes++;
      end
    end
  end
end

function automatic void slice_plan_add(input int frame_number, input int brow, input int bcol, input int kind,
                                       input int index);
  /* verilator no_inline_task */
  slice_deposit_t d;
  d.frame_number = frame_number;
  d.brow         = brow;
  d.bcol         = bcol;
  d.kind         = kind;
  d.index        = index;
  d.bit_index    = $urandom_range(slice_width(kind) - 1, 0);
  d.due          = -1;
  d.done         = 1'b0;
  slice_plan.push_back(d);
endfunction

// ----------------------------------------------------------------------------
// latent_slice_parity, latent_slice_parity_rh0
// ----------------------------------------------------------------------------
// Flat frames alternating by a step of 7, which the default set codes as
// LATENT. Frames 1 to 4 each take a flip in two blocks, every slice register
// twice over the four frames, and frame 5 one block with a flip in an
// encoder and a decoder slice. Each block with a flip must leave non-LATENT,
// counted once, logged once with both side bits as flipped, with IRQ bit 6,
// and the stream and the reference stay exact against the model.
localparam int SLICE_ROI    = 128;
localparam int SLICE_FRAMES = 6;

task automatic test_latent_slice_parity();
  int          rows;
  int          blocks[$];
  bit          enc_side[int];
  bit          dec_side[int];
  int          latent_blocks;
  bit [31:0]   status;
  longint      count;
  frame_note_t total;

  latent_setup(SLICE_ROI, SLICE_ROI, 1);
  request_swap();
  rows = SLICE_ROI / 8;
  max_cycles = 200_000;

  // Rows exclude the frame's refresh row (frame f refreshes row f) and the
  // last two, whose push can follow the next header.
  slice_plan.delete();
  slice_noted.delete();
  for (int f = 1; f <= 4; f++) begin
    int first_row;
    int second_row;
    do first_row = $urandom_range(rows - 3, 1); while (first_row == f);
    do second_row = $urandom_range(rows - 3, 1); while (second_row == f || second_row == first_row);
    slice_plan_add(f, first_row, $urandom_range(rows - 1, 0), (2 * f - 2) % SLICE_KINDS, $urandom_range(6, 1));
    slice_plan_add(f, second_row, $urandom_range(rows - 1, 0), (2 * f - 1) % SLICE_KINDS, $urandom_range(6, 1));
  end
  begin
    int row;
    int col;
    do row = $urandom_range(rows - 3, 1); while (row == 5);
    col = $urandom_range(rows - 1, 0);
    slice_plan_add(5, row, col, SLICE_ENC_L2, $urandom_range(6, 1));
    slice_plan_add(5, row, col, SLICE_DEC_L2, $urandom_range(6, 1));
  end
  foreach (slice_plan[i]) begin
    int key;
    key = slice_block_key(slice_plan[i].frame_number, slice_plan[i].brow, slice_plan[i].bcol);
    if (!enc_side.exists(key)) begin
      blocks.push_back(key);
      enc_side[key] = 1'b0;
      dec_side[key] = 1'b0;
    end
    if (slice_plan[i].kind <= SLICE_ENC_L2) enc_side[key] = 1'b1;
    else dec_side[key] = 1'b1;
    $display("flip planned: frame %0d block (%0d, %0d), %s index %0d bit %0d", slice_plan[i].frame_number,
             slice_plan[i].brow, slice_plan[i].bcol, SLICE_REGISTER_NAMES[slice_plan[i].kind], slice_plan[i].index,
             slice_plan[i].bit_index);
  end
  blocks.sort();

  slice_watch = 1'b1;
  for (int f = 0; f < SLICE_FRAMES; f++) u_source.send_frame(flat_frame((f % 2 == 0) ? 40 : 47, SLICE_ROI, SLICE_ROI));
  drain(SLICE_FRAMES);
  slice_watch = 1'b0;
  latent_report();

  // flips made where planned
  foreach (slice_plan[i]) begin
    if (!slice_plan[i].done)
      fail($sformatf("flip %0d in frame %0d block (%0d, %0d) was never made: %s", i, slice_plan[i].frame_number,
                     slice_plan[i].brow, slice_plan[i].bcol,
                     slice_plan[i].due < 0 ? "no admission record seen" : "cycle of use not reached"));
  end
  check_value("flips deposited", slice_flips, slice_plan.size());

  // stream, reference and the model's view of the vetoes
  check_clean_run(SLICE_FRAMES);
  model_coverage_check(SLICE_FRAMES * rows * rows);
  total = notes_total(1, SLICE_FRAMES - 1);
  latent_blocks = total.latent;
  $display("LATENT blocks in frames 1 to %0d: %0d; vetoes met %0d, of which LATENT would have won %0d",
           SLICE_FRAMES - 1, latent_blocks, model_stat(PM_STAT_VETOES_MET), model_stat(PM_STAT_VETOES_DECISIVE));
  check(latent_blocks > 0, "no LATENT block in the flat steps");
  check_value("vetoed blocks met by the model", model_stat(PM_STAT_VETOES_MET), blocks.size());
  check_value("vetoed blocks that LATENT would have won", model_stat(PM_STAT_VETOES_DECISIVE), blocks.size());

  // count, log and alarm
  read_counter(C_SLICE_PARITY, count);
  check_value("SLICE_PARITY", count, blocks.size());
  log_count_check(blocks.size());
  foreach (blocks[n]) begin
    int frame_number;
    int brow;
    int bcol;
    int detail;
    frame_number = blocks[n] / 1024;
    brow         = (blocks[n] / 32) % 32;
    bcol         = blocks[n] % 32;
    detail       = brow | (bcol << 5) | (int'(enc_side[blocks[n]]) << 10) | (int'(dec_side[blocks[n]]) << 11);
    log_check(n, LOG_SLICE_PARITY, detail, frame_number);
  end
  reg_read(A_IRQ_STATUS, status);
  check(status[IRQ_SEU_CORRECTED] == 1'b1, "IRQ_STATUS bit 6 not set by the slice parity errors");
  irq_status_check(7'h40);
  error_counters_zero(32'(1) << C_SLICE_PARITY);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_tests_slice(output bit found);
  found = 1'b1;
  case (base_name)
    "latent_slice_parity": fork test_latent_slice_parity(); join
    default: found = 1'b0;
  endcase
endtask
