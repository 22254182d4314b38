// ============================================================================
// tb_latent.sv : pag_enc and pag_dec against the network arithmetic
// ============================================================================

module tb_latent;

  import pag_pkg::*;

  localparam string Name = "tb_latent";
  localparam realtime ClockPeriod = 15625ps;
  localparam int Pixels = BLOCK_PIX;
  localparam int Hidden = NUM_HIDDEN;
  localparam int Latents = NUM_LATENTS;
  localparam int MaxIndex = IDX_MAX;
  localparam int MaxReports = 20;
  localparam int Phases = 26;
  localparam int PhaseBlocks = 40;
  localparam int DrainCycles = LAT_LATENT_REC + BLK_DIM + 6;
  localparam int CycleLimit = 200_000;

  // weight profiles of a bank
  localparam int ProfileRandom = 0;
  localparam int ProfileSmall = 1;
  localparam int ProfileDct = 2;
  localparam int ProfileExtreme = 3;
  localparam int ProfileSparse = 4;
  localparam int Profiles = 5;

  // slice kinds, in the order of their use
  localparam int KindEncL1 = 0;
  localparam int KindEncL2 = 1;
  localparam int KindDecL1 = 2;
  localparam int KindDecL2 = 3;
  localparam int Kinds = 4;
  localparam string KindNames[Kinds] = '{"encoder layer 1", "encoder layer 2", "decoder layer 1",
                                          "decoder layer 2"};

  localparam int NumBounds = 9;
  localparam int Bounds[NumBounds] = '{0, 1, 2, 3, 4, 8, 16, 32, 64};

  // ==========================================================================
  // Network arithmetic
  // ==========================================================================
  import "DPI-C" function void lat_w1(input int b, input int j, input int p, input int w);
  import "DPI-C" function void lat_w2(input int b, input int k, input int j, input int w);
  import "DPI-C" function void lat_s1(input int b, input int j, input int s);
  import "DPI-C" function void lat_s2(input int b, input int k, input int s);
  import "DPI-C" function void lat_s3(input int b, input int j, input int s);
  import "DPI-C" function void lat_t(input int b, input int t);
  import "DPI-C" function int lat_dct(input int k, input int p);
  import "DPI-C" function void lat_pixel(input int p, input int x, input int r);
  import "DPI-C" function int lat_block(input int b, input int bound);
  import "DPI-C" function int lat_latent(input int k);
  import "DPI-C" function int lat_rec(input int p);
  import "DPI-C" function int lat_flag(input int n);
  import "DPI-C" function int lat_flag_count();
  import "DPI-C" function int lat_model_mismatches();

  // corners counted by the arithmetic, in its order
  localparam int ModelCorners = 28;
  localparam string ModelCornerNames[ModelCorners] = '{
      "encoder hidden clamped at 0",
      "encoder hidden clamped at 255",
      "decoder hidden clamped at 0",
      "decoder hidden clamped at 255",
      "latent at -128",
      "latent at 127",
      "residual saturated at -1024",
      "residual saturated at 1023",
      "encoder hidden, positive half",
      "encoder hidden, negative half",
      "latent, positive half",
      "latent, negative half",
      "decoder hidden, positive half",
      "decoder hidden, negative half",
      "residual, positive half",
      "residual, negative half",
      "s1 of 0",
      "s1 of 15",
      "s2 of 0",
      "s2 of 15",
      "s3 of 0",
      "s3 of 15",
      "t of 0",
      "t of 15",
      "reconstruction clamped at 0",
      "reconstruction clamped at 767",
      "worst pixel at the bound",
      "worst pixel one past the bound"
  };

  // corners counted by the bench
  localparam int CornerBankChange = 0;
  localparam int CornerParityEncL1 = 1;
  localparam int CornerParityEncL2 = 2;
  localparam int CornerParityDecL1 = 3;
  localparam int CornerParityDecL2 = 4;
  localparam int CornerOk = 5;
  localparam int CornerNotOk = 6;
  localparam int CornerResetTraffic = 7;
  localparam int BenchCorners = 8;
  localparam string BenchCornerNames[BenchCorners] = '{
      "back-to-back blocks on different banks",
      "parity error in an encoder layer-1 slice",
      "parity error in an encoder layer-2 slice",
      "parity error in a decoder layer-1 slice",
      "parity error in a decoder layer-2 slice",
      "bound met",
      "bound missed",
      "reset with blocks in flight"
  };

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  latent_line_t   mode_line;
  wslice_req_t    enc_wstore_l1_req;
  enc_l1_slice_t  wstore_enc_l1_slice;
  wslice_req_t    enc_wstore_l2_req;
  enc_l2_slice_t  wstore_enc_l2_slice;
  latent_pair_t   enc_dec_pair;
  wslice_req_t    dec_wstore_l1_req;
  dec_l1_slice_t  wstore_dec_l1_slice;
  wslice_req_t    dec_wstore_l2_req;
  dec_l2_slice_t  wstore_dec_l2_slice;
  latent_result_t dec_mode_result;
  latent_rec_t    dec_mode_rec;

  pag_enc u_enc (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode_enc_line      (mode_line),
      .enc_wstore_l1_req  (enc_wstore_l1_req),
      .wstore_enc_l1_slice(wstore_enc_l1_slice),
      .enc_wstore_l2_req  (enc_wstore_l2_req),
      .wstore_enc_l2_slice(wstore_enc_l2_slice),
      .enc_dec_pair       (enc_dec_pair)
  );

  pag_dec u_dec (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode_dec_line      (mode_line),
      .enc_dec_pair       (enc_dec_pair),
      .dec_wstore_l1_req  (dec_wstore_l1_req),
      .wstore_dec_l1_slice(wstore_dec_l1_slice),
      .dec_wstore_l2_req  (dec_wstore_l2_req),
      .wstore_dec_l2_slice(wstore_dec_l2_slice),
      .dec_mode_result    (dec_mode_result),
      .dec_mode_rec       (dec_mode_rec)
  );

  bind pag_enc pag_enc_assert u_assert (.*);
  bind pag_dec pag_dec_assert u_assert (.*);

  always #(ClockPeriod / 2) clk = !clk;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  int    cycle = 0;
  int    errors = 0;
  string test_name = Name;

  function automatic void fail(input string what);
    errors++;
    if (errors <= MaxReports) $error("%s: cycle %0d: %s", Name, cycle, what);
  endfunction

  function automatic int urand_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic int random_bound();
    return Bounds[urand_range(0, NumBounds - 1)];
  endfunction

  // ==========================================================================
  // Weight banks
  // ==========================================================================
  int w1_bank [2][Hidden][Pixels];
  int w2_bank [2][Latents][Hidden];
  int s1_bank [2][Hidden];
  int s2_bank [2][Latents];
  int s3_bank [2][Hidden];
  int t_bank  [2];
  int profile_of[2];
  int extreme_loads = 0;

  function automatic int profile_weight(input int profile);
    case (profile)
      ProfileSmall:   return urand_range(-6, 6);
      ProfileExtreme: return (urand_range(0, 3) == 0) ? 0 : ((urand_range(0, 1) == 1) ? 127 : -128);
      ProfileSparse:  return (urand_range(0, 3) == 0) ? urand_range(-128, 127) : 0;
      default:        return urand_range(-128, 127);
    endcase
  endfunction

  function automatic int profile_shift(input int profile, input int layer);
    case (profile)
      ProfileSmall:   return urand_range(0, 3);
      ProfileExtreme: return (urand_range(0, 1) == 1) ? 15 : 0;
      ProfileSparse:  return (layer == 0) ? urand_range(9, 14) : ((layer == 3) ? urand_range(7, 12) : urand_range(2, 8));
      default:        return urand_range(0, 15);
    endcase
  endfunction

  // Rewrites bank b while no block uses it, in the bench and the arithmetic
  task automatic load_bank(input int b, input int profile);
    profile_of[b] = profile;
    if (profile == ProfileDct) begin
      for (int k = 0; k < Latents; k++) begin
        for (int p = 0; p < Pixels; p++) begin
          w1_bank[b][k][p]           = lat_dct(k, p);
          w1_bank[b][Latents + k][p] = -lat_dct(k, p);
        end
        for (int j = 0; j < Hidden; j++) w2_bank[b][k][j] = (j == k) ? 1 : ((j == Latents + k) ? -1 : 0);
        s2_bank[b][k] = 0;
      end
      for (int j = 0; j < Hidden; j++) begin
        s1_bank[b][j] = 9;
        s3_bank[b][j] = 0;
      end
      t_bank[b] = 9;
    end else begin
      for (int j = 0; j < Hidden; j++) begin
        for (int p = 0; p < Pixels; p++) w1_bank[b][j][p] = profile_weight(profile);
        s1_bank[b][j] = profile_shift(profile, 0);
        s3_bank[b][j] = profile_shift(profile, 2);
      end
      for (int k = 0; k < Latents; k++) begin
        for (int j = 0; j < Hidden; j++) w2_bank[b][k][j] = profile_weight(profile);
        s2_bank[b][k] = profile_shift(profile, 1);
      end
      t_bank[b] = profile_shift(profile, 3);
      // the two ends of t alternate over the extreme loads
      if (profile == ProfileExtreme) begin
        t_bank[b] = (extreme_loads % 2 == 0) ? 0 : 15;
        extreme_loads++;
      end
    end

    for (int j = 0; j < Hidden; j++) begin
      for (int p = 0; p < Pixels; p++) lat_w1(b, j, p, w1_bank[b][j][p]);
      lat_s1(b, j, s1_bank[b][j]);
      lat_s3(b, j, s3_bank[b][j]);
    end
    for (int k = 0; k < Latents; k++) begin
      for (int j = 0; j < Hidden; j++) lat_w2(b, k, j, w2_bank[b][k][j]);
      lat_s2(b, k, s2_bank[b][k]);
    end
    lat_t(b, t_bank[b]);
  endtask

  // ==========================================================================
  // Slice server
  // ==========================================================================
  // A request is registered as the select at the end of its cycle X-1, the
  // slice register loads from the select at the end of X and holds
  // otherwise, so the unit reads it in X+1. Parity is computed from the
  // bank's bits, and a planted error flips one bit of the registered slice.
  wslice_req_t   select_enc_l1_q;
  wslice_req_t   select_enc_l2_q;
  wslice_req_t   select_dec_l1_q;
  wslice_req_t   select_dec_l2_q;
  enc_l1_slice_t slice_enc_l1_q;
  enc_l2_slice_t slice_enc_l2_q;
  dec_l1_slice_t slice_dec_l1_q;
  dec_l2_slice_t slice_dec_l2_q;

  assign wstore_enc_l1_slice = slice_enc_l1_q;
  assign wstore_enc_l2_slice = slice_enc_l2_q;
  assign wstore_dec_l1_slice = slice_dec_l1_q;
  assign wstore_dec_l2_slice = slice_dec_l2_q;

  function automatic w1_slice_t w1_columns(input int b, input int r);
    w1_slice_t s;
    for (int j = 0; j < Hidden; j++) begin
      for (int c = 0; c < LINE_PIX; c++) s.weight[j][c] = WEIGHT_W'(w1_bank[b][j][8*r+c]);
      s.parity[j] = ^s.weight[j];
    end
    return s;
  endfunction

  function automatic w2_slice_t w2_rows(input int b, input int m);
    w2_slice_t s;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < Hidden; j++) s.weight[i][j] = WEIGHT_W'(w2_bank[b][2*m+i][j]);
      for (int g = 0; g < Hidden / 8; g++) s.parity[i][g] = ^s.weight[i][8*g+:8];
    end
    return s;
  endfunction

  function automatic enc_l1_slice_t enc_l1_slice(input int b, input int r);
    enc_l1_slice_t s;
    s.w1 = w1_columns(b, r);
    for (int j = 0; j < Hidden; j++) begin
      s.shift[j]        = SHIFT_W'(s1_bank[b][j]);
      s.shift_parity[j] = ^s.shift[j];
    end
    return s;
  endfunction

  function automatic enc_l2_slice_t enc_l2_slice(input int b, input int m);
    enc_l2_slice_t s;
    s.w2 = w2_rows(b, m);
    for (int i = 0; i < 2; i++) begin
      s.shift[i]        = SHIFT_W'(s2_bank[b][2*m+i]);
      s.shift_parity[i] = ^s.shift[i];
    end
    return s;
  endfunction

  function automatic dec_l1_slice_t dec_l1_slice(input int b, input int m);
    dec_l1_slice_t s;
    s.w2 = w2_rows(b, m);
    for (int j = 0; j < Hidden; j++) begin
      s.shift[j]        = SHIFT_W'(s3_bank[b][j]);
      s.shift_parity[j] = ^s.shift[j];
    end
    return s;
  endfunction

  function automatic dec_l2_slice_t dec_l2_slice(input int b, input int r);
    dec_l2_slice_t s;
    s.w1           = w1_columns(b, r);
    s.shift        = SHIFT_W'(t_bank[b]);
    s.shift_parity = ^s.shift;
    return s;
  endfunction

  // planted errors, keyed by Kinds * request cycle + kind, holding the bit
  int plant_bit[int];

  function automatic bit known_request(input wslice_req_t request);
    return request.valid === 1'b1 && !$isunknown(request);
  endfunction

  // ==========================================================================
  // Schedule and expectations, keyed by cycle
  // ==========================================================================
  latent_line_t   line_at    [int];
  wslice_req_t    exp_enc_l1 [int];
  wslice_req_t    exp_enc_l2 [int];
  wslice_req_t    exp_dec_l1 [int];
  wslice_req_t    exp_dec_l2 [int];
  latent_pair_t   exp_pair   [int];
  bit             pair_exact [int];
  latent_result_t exp_result [int];
  bit             result_latents_exact [int];
  bit             result_ok_exact [int];
  latent_rec_t    exp_rec    [int];
  bit             rec_exact  [int];

  int model_corner[ModelCorners];
  int bench_corner[BenchCorners];
  int blocks_scheduled = 0;
  int previous_admission = -100;
  int previous_bank = 0;
  bit count_corners = 1'b1;
  int last_expected = 0;

  typedef struct {
    int x[Pixels];
    int refv[Pixels];
    int bank;
    int bound;
    int plant_kind;   // -1 for none
    int plant_index;
  } block_t;

  // Admission a: lines at a+4+r, every later value at its fixed offset
  task automatic add_block(input block_t blk, input int a);
    int          ok;
    int          latents[Latents];
    bit          enc_plant;
    bit          dec_plant;
    wslice_req_t request;

    for (int p = 0; p < Pixels; p++) lat_pixel(p, blk.x[p], blk.refv[p]);
    ok = lat_block(blk.bank, blk.bound);
    if (lat_model_mismatches() != 0)
      fail($sformatf("block at %0d: the reference model's network differs in %0d latents and residuals from the bench's",
                     a, lat_model_mismatches()));
    for (int k = 0; k < Latents; k++) latents[k] = lat_latent(k);
    enc_plant = blk.plant_kind == KindEncL1 || blk.plant_kind == KindEncL2;
    dec_plant = blk.plant_kind == KindDecL1 || blk.plant_kind == KindDecL2;

    request.valid = 1'b1;
    request.bank  = 1'(blk.bank);
    for (int r = 0; r < BLK_DIM; r++) begin
      latent_line_t line;
      line.valid = 1'b1;
      line.line  = LINE_IDX_W'(r);
      line.bank  = 1'(blk.bank);
      line.bound = BOUND_W'(blk.bound);
      for (int c = 0; c < LINE_PIX; c++) begin
        line.diff[c]    = RES_W'(blk.x[8*r+c] - blk.refv[8*r+c]);
        line.cur[c]     = IDX_W'(blk.x[8*r+c]);
        line.ref_pix[c] = IDX_W'(blk.refv[8*r+c]);
      end
      line.next = '0;
      line_at[a+LAT_ENC_IN+r] = line;
      request.index = LINE_IDX_W'(r);
      exp_enc_l1[a+LAT_ENC_IN-1+r] = request;
      exp_dec_l2[a+LAT_DEC_HIDDEN-2+r] = request;
    end

    for (int m = 0; m < NUM_PAIRS; m++) begin
      latent_pair_t pair;
      request.index = LINE_IDX_W'(m);
      exp_enc_l2[a+LAT_HIDDEN-2+m]  = request;
      exp_dec_l1[a+LAT_LATENTS-1+m] = request;
      pair.next        = '0;
      pair.valid       = 1'b1;
      pair.pair        = LINE_IDX_W'(m);
      pair.bank        = 1'(blk.bank);
      pair.slice_error = blk.plant_kind == KindEncL1 || (blk.plant_kind == KindEncL2 && m >= blk.plant_index);
      for (int i = 0; i < 2; i++) pair.latent[i] = LATENT_W'(latents[2*m+i]);
      exp_pair[a+LAT_LATENTS+m]   = pair;
      pair_exact[a+LAT_LATENTS+m] = !enc_plant;
    end

    begin
      latent_result_t result;
      result.valid     = 1'b1;
      result.ok        = 1'(ok);
      result.enc_error = enc_plant;
      result.dec_error = dec_plant;
      for (int k = 0; k < Latents; k++) result.latent[k] = LATENT_W'(latents[k]);
      exp_result[a+LAT_LATENT_OK]           = result;
      result_latents_exact[a+LAT_LATENT_OK] = !enc_plant;
      result_ok_exact[a+LAT_LATENT_OK]      = !enc_plant && !dec_plant;
    end

    for (int r = 0; r < BLK_DIM; r++) begin
      latent_rec_t rec;
      rec.valid = 1'b1;
      rec.line  = LINE_IDX_W'(r);
      for (int c = 0; c < LINE_PIX; c++) rec.pix[c] = IDX_W'(lat_rec(8 * r + c));
      exp_rec[a+LAT_LATENT_REC+r]   = rec;
      rec_exact[a+LAT_LATENT_REC+r] = !enc_plant && !dec_plant;
    end

    // the planted bit, in the slice loaded for the request of that cycle
    if (blk.plant_kind >= 0) begin
      int request_cycle;
      int width;
      case (blk.plant_kind)
        KindEncL1: begin
          request_cycle = a + LAT_ENC_IN - 1 + blk.plant_index;
          width         = $bits(enc_l1_slice_t);
        end
        KindEncL2: begin
          request_cycle = a + LAT_HIDDEN - 2 + blk.plant_index;
          width         = $bits(enc_l2_slice_t);
        end
        KindDecL1: begin
          request_cycle = a + LAT_LATENTS - 1 + blk.plant_index;
          width         = $bits(dec_l1_slice_t);
        end
        default: begin
          request_cycle = a + LAT_DEC_HIDDEN - 2 + blk.plant_index;
          width         = $bits(dec_l2_slice_t);
        end
      endcase
      plant_bit[Kinds*request_cycle+blk.plant_kind] = urand_range(0, width - 1);
      bench_corner[CornerParityEncL1+blk.plant_kind]++;
    end

    // corners of clean blocks only
    if (count_corners && blk.plant_kind < 0) begin
      for (int n = 0; n < ModelCorners; n++) if (lat_flag(n) > 0) model_corner[n]++;
      bench_corner[ok ? CornerOk : CornerNotOk]++;
    end
    if (a - previous_admission == SLOT_CYCLES && blk.bank != previous_bank) bench_corner[CornerBankChange]++;
    previous_admission = a;
    previous_bank      = blk.bank;
    if (a + LAT_LATENT_REC + BLK_DIM > last_expected) last_expected = a + LAT_LATENT_REC + BLK_DIM;
    blocks_scheduled++;
  endtask

  // ==========================================================================
  // Block contents
  // ==========================================================================
  // residual d over a random reference that keeps both in range
  function automatic void place(inout block_t blk, input int p, input int d);
    blk.refv[p] = urand_range((d < 0) ? -d : 0, (d > 0) ? MaxIndex - d : MaxIndex);
    blk.x[p]    = blk.refv[p] + d;
  endfunction

  function automatic block_t new_block(input int bank);
    /* verilator no_inline_task */
    block_t blk;
    int     kind;
    int     step;
    blk.bank        = bank;
    blk.bound       = random_bound();
    blk.plant_kind  = -1;
    blk.plant_index = 0;
    kind = urand_range(0, 7);
    step = urand_range(-40, 40);
    for (int p = 0; p < Pixels; p++) begin
      case (kind)
        0, 1: begin
          blk.x[p]    = urand_range(0, MaxIndex);
          blk.refv[p] = urand_range(0, MaxIndex);
        end
        2:       place(blk, p, urand_range(-3, 3));
        3:       place(blk, p, urand_range(-60, 60));
        4:       place(blk, p, step);
        5:       place(blk, p, step + urand_range(-1, 1));
        6:       place(blk, p, 0);
        default: begin
          blk.x[p]    = (urand_range(0, 1) == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
          blk.refv[p] = (urand_range(0, 1) == 1) ? MaxIndex - urand_range(0, 3) : urand_range(0, 3);
        end
      endcase
    end
    return blk;
  endfunction

  // ==========================================================================
  // Stimulus, slice server and cycle count
  // ==========================================================================
  // At every edge the slices selected in the cycle before are loaded and the
  // requests of this cycle are selected, then the cycle count moves on and
  // the new cycle's line is driven with the request for the line after it.
  always @(posedge clk) begin
    if (known_request(select_enc_l1_q)) begin
      enc_l1_slice_t s;
      s = enc_l1_slice(int'(select_enc_l1_q.bank), int'(select_enc_l1_q.index));
      if (plant_bit.exists(Kinds * (cycle - 1) + KindEncL1))
        s[plant_bit[Kinds*(cycle-1)+KindEncL1]] ^= 1'b1;
      slice_enc_l1_q <= s;
    end
    if (known_request(select_enc_l2_q)) begin
      enc_l2_slice_t s;
      s = enc_l2_slice(int'(select_enc_l2_q.bank), int'(select_enc_l2_q.index));
      if (plant_bit.exists(Kinds * (cycle - 1) + KindEncL2))
        s[plant_bit[Kinds*(cycle-1)+KindEncL2]] ^= 1'b1;
      slice_enc_l2_q <= s;
    end
    if (known_request(select_dec_l1_q)) begin
      dec_l1_slice_t s;
      s = dec_l1_slice(int'(select_dec_l1_q.bank), int'(select_dec_l1_q.index));
      if (plant_bit.exists(Kinds * (cycle - 1) + KindDecL1))
        s[plant_bit[Kinds*(cycle-1)+KindDecL1]] ^= 1'b1;
      slice_dec_l1_q <= s;
    end
    if (known_request(select_dec_l2_q)) begin
      dec_l2_slice_t s;
      s = dec_l2_slice(int'(select_dec_l2_q.bank), int'(select_dec_l2_q.index));
      if (plant_bit.exists(Kinds * (cycle - 1) + KindDecL2))
        s[plant_bit[Kinds*(cycle-1)+KindDecL2]] ^= 1'b1;
      slice_dec_l2_q <= s;
    end

    if (rst_n) begin
      select_enc_l1_q <= enc_wstore_l1_req;
      select_enc_l2_q <= enc_wstore_l2_req;
      select_dec_l1_q <= dec_wstore_l1_req;
      select_dec_l2_q <= dec_wstore_l2_req;
    end else begin
      select_enc_l1_q <= '0;
      select_enc_l2_q <= '0;
      select_dec_l1_q <= '0;
      select_dec_l2_q <= '0;
    end

    cycle = cycle + 1;
    if (rst_n) mode_line <= line_with_next(cycle);
    else mode_line <= '0;
  end

  // the line due in cycle c, or an idle line, carrying the W1 request of c + 1
  function automatic latent_line_t line_with_next(input int c);
    latent_line_t line;
    line = line_at.exists(c) ? line_at[c] : '0;
    line.next = '0;
    if (line_at.exists(c + 1)) begin
      line.next.valid = 1'b1;
      line.next.bank  = line_at[c+1].bank;
      line.next.index = line_at[c+1].line;
    end
    return line;
  endfunction

  // ==========================================================================
  // Checks, in the middle of every cycle
  // ==========================================================================
  int checked_requests = 0;
  int checked_pairs = 0;
  int checked_results = 0;
  int checked_recs = 0;

  function automatic void check_request(input string port, input wslice_req_t seen, input bit expected,
                                        input wslice_req_t value);
    if (!expected) begin
      if (seen.valid !== 1'b0) fail($sformatf("%s valid is %b with no request due", port, seen.valid));
      return;
    end
    checked_requests++;
    if (seen !== value)
      fail($sformatf("%s is valid %b bank %b index %0d, expected bank %0d index %0d", port, seen.valid,
                     seen.bank, seen.index, value.bank, value.index));
  endfunction

  function automatic void check_pair(input latent_pair_t seen, input bit expected, input latent_pair_t value,
                                     input bit exact);
    int admission;
    if (!expected) begin
      if (seen.valid !== 1'b0) fail($sformatf("enc_dec_pair valid is %b with no pair due", seen.valid));
      return;
    end
    checked_pairs++;
    admission = cycle - LAT_LATENTS - int'(value.pair);
    if (seen.valid !== 1'b1 || seen.pair !== value.pair || seen.bank !== value.bank ||
        seen.slice_error !== value.slice_error)
      fail($sformatf("block at %0d: pair valid %b index %0d bank %b slice_error %b, expected index %0d bank %0d slice_error %0d",
                     admission, seen.valid, seen.pair, seen.bank, seen.slice_error, value.pair, value.bank,
                     value.slice_error));
    else if (exact && seen.latent !== value.latent)
      fail($sformatf("block at %0d: pair %0d latents (%0d, %0d), expected (%0d, %0d)", admission, value.pair,
                     $signed(seen.latent[0]), $signed(seen.latent[1]), $signed(value.latent[0]),
                     $signed(value.latent[1])));
  endfunction

  function automatic void check_result(input latent_result_t seen, input bit expected,
                                       input latent_result_t value, input bit latents_exact, input bit ok_exact);
    int admission;
    if (!expected) begin
      if (seen.valid !== 1'b0) fail($sformatf("dec_mode_result valid is %b with no result due", seen.valid));
      return;
    end
    checked_results++;
    admission = cycle - LAT_LATENT_OK;
    if (seen.valid !== 1'b1 || seen.enc_error !== value.enc_error || seen.dec_error !== value.dec_error)
      fail($sformatf("block at %0d: result valid %b enc_error %b dec_error %b, expected enc_error %0d dec_error %0d",
                     admission, seen.valid, seen.enc_error, seen.dec_error, value.enc_error, value.dec_error));
    if (ok_exact && seen.ok !== value.ok)
      fail($sformatf("block at %0d: result ok %b, expected %0d", admission, seen.ok, value.ok));
    if (latents_exact && seen.latent !== value.latent)
      fail($sformatf("block at %0d: result latents %h, expected %h", admission, seen.latent, value.latent));
  endfunction

  function automatic void check_rec(input latent_rec_t seen, input bit expected, input latent_rec_t value,
                                    input bit exact);
    int admission;
    if (!expected) begin
      if (seen.valid !== 1'b0) fail($sformatf("dec_mode_rec valid is %b with no line due", seen.valid));
      return;
    end
    checked_recs++;
    admission = cycle - LAT_LATENT_REC - int'(value.line);
    if (seen.valid !== 1'b1 || seen.line !== value.line)
      fail($sformatf("block at %0d: reconstructed line valid %b index %0d, expected %0d", admission, seen.valid,
                     seen.line, value.line));
    else if (exact && seen.pix !== value.pix)
      for (int c = 0; c < LINE_PIX; c++) begin
        if (seen.pix[c] !== value.pix[c]) begin
          fail($sformatf("block at %0d: line %0d pixel %0d is %0d, expected %0d", admission, value.line, c,
                         seen.pix[c], value.pix[c]));
          break;
        end
      end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check_request("enc_wstore_l1_req", enc_wstore_l1_req, exp_enc_l1.exists(cycle),
                    exp_enc_l1.exists(cycle) ? exp_enc_l1[cycle] : '0);
      check_request("enc_wstore_l2_req", enc_wstore_l2_req, exp_enc_l2.exists(cycle),
                    exp_enc_l2.exists(cycle) ? exp_enc_l2[cycle] : '0);
      check_request("dec_wstore_l1_req", dec_wstore_l1_req, exp_dec_l1.exists(cycle),
                    exp_dec_l1.exists(cycle) ? exp_dec_l1[cycle] : '0);
      check_request("dec_wstore_l2_req", dec_wstore_l2_req, exp_dec_l2.exists(cycle),
                    exp_dec_l2.exists(cycle) ? exp_dec_l2[cycle] : '0);
      check_pair(enc_dec_pair, exp_pair.exists(cycle), exp_pair.exists(cycle) ? exp_pair[cycle] : '0,
                 pair_exact.exists(cycle) && pair_exact[cycle]);
      check_result(dec_mode_result, exp_result.exists(cycle), exp_result.exists(cycle) ? exp_result[cycle] : '0,
                   result_latents_exact.exists(cycle) && result_latents_exact[cycle],
                   result_ok_exact.exists(cycle) && result_ok_exact[cycle]);
      check_rec(dec_mode_rec, exp_rec.exists(cycle), exp_rec.exists(cycle) ? exp_rec[cycle] : '0,
                rec_exact.exists(cycle) && rec_exact[cycle]);
    end
    forget(cycle);
  end

  function automatic void forget(input int c);
    line_at.delete(c);
    exp_enc_l1.delete(c);
    exp_enc_l2.delete(c);
    exp_dec_l1.delete(c);
    exp_dec_l2.delete(c);
    exp_pair.delete(c);
    pair_exact.delete(c);
    exp_result.delete(c);
    result_latents_exact.delete(c);
    result_ok_exact.delete(c);
    exp_rec.delete(c);
    rec_exact.delete(c);
    for (int k = 0; k < Kinds; k++) plant_bit.delete(Kinds * (c - 2) + k);
  endfunction

  // ==========================================================================
  // Reset under traffic
  // ==========================================================================
  // rst_n falls a quarter cycle after an edge. Everything due from that
  // cycle on is dropped, and the units must stay quiet until new lines come.
  int results_dropped = 0;

  task automatic reset_in_traffic(input int low_cycles);
    int from;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    from  = cycle;
    foreach (exp_result[c]) if (c >= from) results_dropped++;
    for (int c = from; c <= last_expected + 1; c++) forget(c);
    bench_corner[CornerResetTraffic]++;
    repeat (low_cycles) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // Both banks take a new profile while no block is in flight. Blocks then
  // follow one another every slot, now and then after a gap, and mostly
  // alternate banks. In every third phase one block of four has an error
  // planted in one slice kind, with clean blocks on both sides.
  task automatic run_phase(input int phase, input int count, input bit plant, input int reset_after);
    int a;
    int bank;
    int planted[int];
    load_bank(0, phase % Profiles);
    load_bank(1, (phase + 1 + phase / Profiles) % Profiles);
    $display("%s: phase %0d, bank 0 profile %0d t %0d, bank 1 profile %0d t %0d%s", Name, phase,
             profile_of[0], t_bank[0], profile_of[1], t_bank[1], plant ? ", slice errors planted" : "");
    if (plant) for (int k = 0; k < Kinds; k++) planted[6 + 8 * k + urand_range(0, 3)] = k;

    a    = cycle + 2;
    bank = urand_range(0, 1);
    for (int n = 0; n < count; n++) begin
      block_t blk;
      if (n > 0 && urand_range(0, 3) != 0) bank = 1 - bank;
      blk = new_block(bank);
      if (planted.exists(n)) begin
        blk.plant_kind  = planted[n];
        blk.plant_index = urand_range(0, BLK_DIM - 1);
      end
      add_block(blk, a);
      a += SLOT_CYCLES;
      if (!planted.exists(n) && !planted.exists(n + 1) && urand_range(0, 3) == 0) a += urand_range(1, 12);
    end

    if (reset_after > 0) begin
      while (cycle < a - SLOT_CYCLES * count + reset_after) @(posedge clk);
      reset_in_traffic(3);
    end
    while (cycle <= last_expected + 2) @(posedge clk);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      fail($sformatf("still running after %0d cycles", CycleLimit));
      $fatal(1, "%s: cycle limit", Name);
    end
  end

  initial begin
    int seed;
    int missing;
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (lat_flag_count() != ModelCorners)
      $fatal(1, "%s: the arithmetic counts %0d corners, the bench names %0d", Name, lat_flag_count(), ModelCorners);

    // reset with the ports quiet
    mode_line = '0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b1;

    for (int phase = 0; phase < Phases; phase++) run_phase(phase, PhaseBlocks, phase % 3 == 1, 0);

    // a reset with blocks in flight, then blocks again
    count_corners = 1'b0;
    run_phase(Phases, 12, 1'b0, 5 * SLOT_CYCLES + 3);
    count_corners = 1'b1;
    run_phase(Phases + 1, 12, 1'b0, 0);
    repeat (DrainCycles) @(posedge clk);

    // nothing left unchecked
    if (exp_result.num() != 0 || exp_rec.num() != 0 || exp_pair.num() != 0)
      fail($sformatf("%0d results, %0d pairs and %0d lines never came due", exp_result.num(), exp_pair.num(),
                     exp_rec.num()));
    if (checked_results != blocks_scheduled - results_dropped)
      fail($sformatf("%0d results checked of %0d blocks", checked_results, blocks_scheduled - results_dropped));

    // corners
    missing = 0;
    $display("%s: %0d blocks, %0d requests, %0d pairs, %0d results and %0d lines checked", Name,
             blocks_scheduled, checked_requests, checked_pairs, checked_results, checked_recs);
    $display("%s: corners, in blocks without a planted error:", Name);
    for (int n = 0; n < ModelCorners; n++) begin
      $display("  %-40s %6d", ModelCornerNames[n], model_corner[n]);
      if (model_corner[n] == 0) missing++;
    end
    for (int n = 0; n < BenchCorners; n++) begin
      $display("  %-40s %6d", BenchCornerNames[n], bench_corner[n]);
      if (bench_corner[n] == 0) missing++;
    end
    if (missing > 0) fail($sformatf("%0d counted corners were never reached", missing));

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
