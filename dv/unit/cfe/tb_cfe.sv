// =============================================================================
// tb_cfe.sv : estimator and threshold unit testbench
// =============================================================================

module tb_cfe;
  import eu_pkg::*;

  // ===========================================================================
  // Clock, reset and controls
  // ===========================================================================

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = !clk_i;
  end

  // Cycle watchdog, which bounds every wait of the test
  localparam int unsigned WatchdogCycles = 4_000_000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("TEST FAILED: watchdog, no end in %0d cycles", WatchdogCycles);
    $finish;
  end

  cfg_t        cfg;
  logic        range_pass;
  logic        flush;

  logic        in_valid;
  logic        in_ready;
  cfe_in_t     in_data;
  logic        cfe_valid;
  logic        cfe_ready;
  cfe_out_t    cfe_data;
  thr_in_t     thr_data;
  logic        thr_valid;
  logic        thr_ready;
  logic        gate;
  logic        dec_valid;
  logic        dec_ready;
  dop_dec_t    dec;
  logic        cand_valid;
  logic        cand_ready;
  cand_t       cand;
  logic        cfe_busy;
  logic        thr_busy;

  // Stall pattern of the current job, in percent
  int unsigned in_rate;
  int unsigned gate_rate;
  int unsigned ready_rate;
  bit          hold;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  eu_cfe u_cfe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .range_pass_i(range_pass),
      .flush_i     (flush),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_data),
      .out_valid_o (cfe_valid),
      .out_ready_i (cfe_ready),
      .out_o       (cfe_data),
      .busy_o      (cfe_busy)
  );

  // Random stalls between the two units
  assign thr_valid = cfe_valid && gate;
  assign cfe_ready = thr_ready && gate;

  // Clutter-map flag of a cell, a parity of its power and index bits chosen
  // per job, so it holds still while the cell waits
  logic [PowerW-1:0] cm_power_mask;
  logic [RangeW-1:0] cm_idx_mask;
  logic              cm_invert;
  logic              cm_drive;

  assign thr_data.cut = cfe_data;
  assign thr_data.cmflag = cm_drive && (^(cfe_data.power & cm_power_mask)
                                      ^ ^(cfe_data.idx & cm_idx_mask) ^ cm_invert);

  eu_thr u_thr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .range_pass_i(range_pass),
      .flush_i     (flush),
      .in_valid_i  (thr_valid),
      .in_ready_o  (thr_ready),
      .in_i        (thr_data),
      .dec_valid_o (dec_valid),
      .dec_ready_i (dec_ready),
      .dec_o       (dec),
      .cand_valid_o(cand_valid),
      .cand_ready_i(cand_ready),
      .cand_o      (cand),
      .busy_o      (thr_busy)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef longint unsigned u64_t;

  int unsigned errors;  // sequence and model
  int unsigned monitor_errors;
  int unsigned reset_errors;
  int unsigned z_checks;
  int unsigned dec_checks;
  int unsigned cand_checks;
  int unsigned marker_checks;
  int unsigned equal_rank_checks;
  int unsigned cm_checks;
  int unsigned cm_changes;

  // Statistic Z of section 10.2 from the reference cells of each used side
  function automatic u64_t model_z(input u64_t lead[$], input u64_t lag[$], input int mode,
                                   input int group, input int rank);
    u64_t sum_lead;
    u64_t sum_lag;
    u64_t pool[$];
    u64_t result;
    sum_lead = 0;
    sum_lag  = 0;
    foreach (lead[i]) sum_lead += lead[i];
    foreach (lag[i]) sum_lag += lag[i];
    case (mode)
      0: return sum_lead + sum_lag;
      1: begin
        if (lead.size() == 0) return sum_lag;
        if (lag.size() == 0) return sum_lead;
        return (sum_lead > sum_lag) ? sum_lead : sum_lag;
      end
      2: begin
        if (lead.size() == 0) return sum_lag;
        if (lag.size() == 0) return sum_lead;
        return (sum_lead < sum_lag) ? sum_lead : sum_lag;
      end
      default: begin
        if (mode == 5) begin
          for (int start = 0; start < lead.size(); start += group) begin
            u64_t total = 0;
            for (int j = 0; j < group; j++) total += lead[start+j];
            pool.push_back(total);
          end
          for (int start = 0; start < lag.size(); start += group) begin
            u64_t total = 0;
            for (int j = 0; j < group; j++) total += lag[start+j];
            pool.push_back(total);
          end
        end else begin
          foreach (lead[i]) pool.push_back(lead[i]);
          foreach (lag[i]) pool.push_back(lag[i]);
        end
        pool.sort();
        if (rank < 1 || rank > pool.size()) begin
          $display("TEST FAILED: model rank %0d outside list of %0d", rank, pool.size());
          $fatal(1);
        end
        if (mode == 3) return pool[rank-1];
        result = 0;
        for (int j = 0; j < rank; j++) result += pool[j];
        // With every group counted the censored sum is the plain sum
        if (rank == pool.size()) begin
          if (result != sum_lead + sum_lag) begin
            $display("TEST FAILED: model censored sum at k = p differs from the plain sum");
            errors++;
          end
          equal_rank_checks++;
        end
        return result;
      end
    endcase
  endfunction

  // Lq(v) of section 10.6, with the table computed from its definition
  function automatic int model_log(input logic [127:0] v);
    int  lead;
    int  frac;
    real table_value;
    lead = 0;
    for (int b = 0; b < 128; b++) if (v[b]) lead = b;
    frac = int'(((v << 5) >> lead) & 128'd31);
    table_value = 256.0 * $ln(1.0 + real'(frac) / 32.0) / $ln(2.0);
    return 256 * lead + int'($floor(table_value + 0.5));
  endfunction

  function automatic void model_threshold(input u64_t x, input u64_t z, input scale_t scale,
                                          output bit detect, output logic [15:0] margin);
    logic [127:0] lhs;
    logic [127:0] product;
    logic [127:0] rhs;
    int           diff;
    lhs     = 128'(x) << 26;
    product = 128'(scale.mant) * 128'(z);
    rhs     = product << scale.expo;
    detect  = (lhs > rhs);
    if (x == 0) begin
      margin = 16'h8000;
    end else if (product == 0) begin
      margin = 16'h7FFF;
    end else begin
      diff = model_log(128'(x)) - model_log(product) - 256 * (int'(scale.expo) - 26);
      if (diff > 32767) diff = 32767;
      if (diff < -32768) diff = -32768;
      margin = 16'(diff);
    end
  endfunction

  // ===========================================================================
  // Stimulus and expectations
  // ===========================================================================

  cfe_in_t  stim_q[$];
  cfe_out_t exp_cfe_q[$];
  dop_dec_t exp_dec_q[$];
  cand_t    exp_cand_q[$];

  // One line of the pass under test: Doppler line, mirrored row or
  // one-sided row, with its expected estimator and threshold outputs.
  task automatic add_line(input u64_t x[$], input bit dflag[$], input bit range,
                          input bit one_side);
    cfar_cfg_t c;
    int        length;
    int        p;
    int        g;
    int        w;
    int        group;
    c      = range ? cfg.rcfar : cfg.dcfar;
    length = x.size();
    p      = int'(c.ref_cells);
    g      = int'(c.guard);
    w      = p + g;
    group  = (c.mode == MODE_SUM) ? (1 << c.group_log2) : 1;

    // Stream, built as the feeders build it
    if (!range) begin
      for (int pos = 0; pos < length + 2 * w; pos++) begin
        cfe_in_t e;
        int      bin;
        if (pos < w) bin = length - w + pos;
        else if (pos < w + length) bin = pos - w;
        else bin = pos - w - length;
        e.power     = PowerW'(x[bin]);
        e.dflag     = dflag[bin];
        e.idx       = RangeW'(bin);
        e.side      = SIDE_BOTH;
        e.seg_last  = (pos == length + 2 * w - 1);
        e.line_last = e.seg_last;
        stim_q.push_back(e);
      end
    end else if (!one_side) begin
      int cells[$];
      for (int j = g + 1; j <= p + 2 * g; j++) cells.push_back(j);
      for (int j = 0; j < length; j++) cells.push_back(j);
      for (int j = length - 1 - p - 2 * g; j <= length - 2 - g; j++) cells.push_back(j);
      foreach (cells[pos]) begin
        cfe_in_t e;
        e.power     = PowerW'(x[cells[pos]]);
        e.dflag     = dflag[cells[pos]];
        e.idx       = RangeW'(cells[pos]);
        e.side      = SIDE_BOTH;
        e.seg_last  = (pos == cells.size() - 1);
        e.line_last = e.seg_last;
        stim_q.push_back(e);
      end
    end else begin
      for (int segment = 0; segment < 3; segment++) begin
        int    cells[$];
        side_e side;
        cells.delete();
        if (segment == 0) begin
          side = SIDE_LAG;
          for (int j = 0; j < w; j++) cells.push_back(-1);
          for (int j = 0; j < 2 * w; j++) cells.push_back(j);
        end else if (segment == 1) begin
          side = SIDE_BOTH;
          for (int j = 0; j < length; j++) cells.push_back(j);
        end else begin
          side = SIDE_LEAD;
          for (int j = length - 2 * w; j < length; j++) cells.push_back(j);
          for (int j = 0; j < w; j++) cells.push_back(-1);
        end
        foreach (cells[pos]) begin
          cfe_in_t e;
          if (cells[pos] < 0) begin
            e.power = '0;
            e.dflag = 1'($urandom_range(1));
            e.idx   = RangeW'($urandom);
          end else begin
            e.power = PowerW'(x[cells[pos]]);
            e.dflag = dflag[cells[pos]];
            e.idx   = RangeW'(cells[pos]);
          end
          e.side      = side;
          e.seg_last  = (pos == cells.size() - 1);
          e.line_last = e.seg_last && (segment == 2);
          stim_q.push_back(e);
        end
      end
    end

    // Expected results, from the window definitions of section 10.1
    for (int cut = 0; cut < length; cut++) begin
      u64_t            lead   [$];
      u64_t            lag    [$];
      side_e           side;
      int              rank;
      scale_t          scale;
      cfe_out_t        o;
      bit              detect;
      logic     [15:0] margin;

      side = SIDE_BOTH;
      if (range && one_side && cut < w) side = SIDE_LAG;
      else if (range && one_side && cut >= length - w) side = SIDE_LEAD;

      for (int j = cut - w; j <= cut - g - 1; j++) begin
        int source;
        if (!range) source = (j + length) % length;
        else if (j < 0) source = p + 2 * g + 1 + j;
        else source = j;
        if (side != SIDE_LAG) lead.push_back(x[source]);
      end
      for (int j = cut + g + 1; j <= cut + w; j++) begin
        int source;
        if (!range) source = j % length;
        else if (j > length - 1) source = length - 2 - p - 2 * g + (j - (length - 1));
        else source = j;
        if (side != SIDE_LEAD) lag.push_back(x[source]);
      end

      rank        = (side == SIDE_BOTH) ? int'(c.rank) : int'(c.edge_rank);
      scale       = (side == SIDE_BOTH) ? c.scale : c.edge_scale;

      o.power     = PowerW'(x[cut]);
      o.dflag     = dflag[cut];
      o.z         = ZW'(model_z(lead, lag, int'(c.mode), group, rank));
      o.side      = side;
      o.idx       = RangeW'(cut);
      o.line_last = (cut == length - 1);
      exp_cfe_q.push_back(o);

      model_threshold(x[cut], u64_t'(o.z), scale, detect, margin);
      if (!range) begin
        dop_dec_t d;
        d.flag      = detect;
        d.idx       = DopplerW'(cut);
        d.line_last = (cut == length - 1);
        exp_dec_q.push_back(d);
      end else begin
        bit pick;
        bit cmflag;
        bit final_pick;
        case (cfg.combine)
          COMBINE_AND:     pick = dflag[cut] && detect;
          COMBINE_OR:      pick = dflag[cut] || detect;
          COMBINE_DOPPLER: pick = dflag[cut];
          default:         pick = detect;
        endcase

        // Clutter-map term, left out with CM_INIT
        cmflag = (^(PowerW'(x[cut]) & cm_power_mask)) ^ (^(RangeW'(cut) & cm_idx_mask)) ^ cm_invert;
        final_pick = pick;
        if (cfg.cm_en && !cfg.cm_init) begin
          case (cfg.cm_comb)
            2'd0:    final_pick = pick && cmflag;
            2'd1:    final_pick = pick || cmflag;
            default: final_pick = cmflag;
          endcase
          cm_checks++;
          if (final_pick != pick) cm_changes++;
        end
        pick = final_pick;
        if (pick) begin
          cand_t k;
          k.cand      = 1'b1;
          k.idx       = RangeW'(cut);
          k.power     = PowerW'(x[cut]);
          k.z         = o.z;
          k.margin    = margin;
          k.dflag     = dflag[cut];
          k.rflag     = detect;
          k.one_sided = (side != SIDE_BOTH);
          exp_cand_q.push_back(k);
        end
        if (cut == length - 1) begin
          exp_cand_q.push_back('0);
        end
      end
    end
  endtask

  // ===========================================================================
  // Random configuration and data
  // ===========================================================================

  int unsigned data_style;

  function automatic u64_t random_cell();
    case (data_style)
      0: return u64_t'($urandom_range(3));
      1: return u64_t'($urandom_range(1)) * 1000;
      2: return u64_t'($urandom) & 64'h7FFF_FFFF;
      3:
      return ($urandom_range(
          7
      ) == 0) ? u64_t'($urandom) & 64'h7FFF_FFFF : u64_t'($urandom_range(
          1 << 20
      ));
      default: return u64_t'($urandom_range(1 << 16));
    endcase
  endfunction

  function automatic cfar_cfg_t random_cfar(input int max_window, input bit edge_used);
    cfar_cfg_t c;
    int        p;
    int        g;
    int        group_log2;
    int        list_len;
    int        cells_in_z;
    int        target_log2;

    c          = '0;
    // NLOG2 is ignored outside SUM, so it is left random there
    c.mode     = cfar_mode_e'($urandom_range(0, 5));
    group_log2 = int'($urandom_range(0, 3));
    do begin
      p = ($urandom_range(3) == 0) ? int'($urandom_range(2, RefMax)) : int'($urandom_range(2, 16));
      if (c.mode == MODE_SUM) begin
        p = ((p + (1 << group_log2) - 1) >> group_log2) << group_log2;
      end
      g = int'($urandom_range(0, GuardMax));
    end while (p + g > max_window || p > RefMax);
    c.ref_cells  = RefW'(p);
    c.guard      = GuardW'(g);
    c.group_log2 = 2'(group_log2);

    list_len     = (c.mode == MODE_SUM) ? 2 * p / (1 << group_log2) : 2 * p;
    if (c.mode inside {MODE_OS, MODE_CM, MODE_SUM}) begin
      case ($urandom_range(
          3
      ))
        0: c.rank = RankW'(list_len);
        1: c.rank = RankW'(1);
        default: c.rank = RankW'($urandom_range(1, list_len));
      endcase
      if (edge_used) begin
        c.edge_rank = ($urandom_range(1) == 0) ? EdgeRkW'(list_len / 2) :
            EdgeRkW'($urandom_range(1, list_len / 2));
      end
    end else begin
      c.rank = RankW'($urandom);
      if (edge_used) c.edge_rank = EdgeRkW'($urandom);
    end

    // Scale near 1/(cells in Z) for a mix of decisions, or anywhere
    case (c.mode)
      MODE_CA: cells_in_z = 2 * p;
      MODE_GO, MODE_SO: cells_in_z = p;
      MODE_OS: cells_in_z = 1;
      MODE_CM: cells_in_z = int'(c.rank);
      default: cells_in_z = int'(c.rank) << group_log2;
    endcase
    target_log2 = $clog2(cells_in_z);
    c.scale.mant = MantW'($urandom);
    c.edge_scale.mant = MantW'($urandom);
    if ($urandom_range(3) == 0) begin
      c.scale.expo      = ExpW'($urandom);
      c.edge_scale.expo = ExpW'($urandom);
    end else begin
      c.scale.expo      = ExpW'(11 - target_log2 + int'($urandom_range(0, 4)));
      c.edge_scale.expo = ExpW'(12 - target_log2 + int'($urandom_range(0, 4)));
    end
    if (!edge_used) begin
      c.edge_scale = '0;
      c.edge_rank  = '0;
    end
    return c;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  int unsigned accepted;
  int unsigned input_stalls;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid   <= 1'b0;
      gate       <= 1'b0;
      dec_ready  <= 1'b0;
      cand_ready <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_valid <= 1'b0;
        if (!flush) accepted++;
      end
      if (in_valid && !in_ready) input_stalls++;
      if ((!in_valid || in_ready) && !hold && (stim_q.size() != 0) && ($urandom_range(
              99
          ) < in_rate)) begin
        in_data  <= stim_q.pop_front();
        in_valid <= 1'b1;
      end
      gate       <= ($urandom_range(99) < gate_rate);
      dec_ready  <= ($urandom_range(99) < ready_rate);
      cand_ready <= ($urandom_range(99) < ready_rate);
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && !flush) begin
      if (cfe_valid && cfe_ready) begin
        if (exp_cfe_q.size() == 0) begin
          $display("TEST FAILED: unexpected estimator output %p", cfe_data);
          monitor_errors++;
        end else begin
          cfe_out_t expected;
          expected = exp_cfe_q.pop_front();
          z_checks++;
          if (cfe_data !== expected) begin
            $display("TEST FAILED: estimator CUT %0d got %p expected %p", expected.idx, cfe_data,
                     expected);
            monitor_errors++;
          end
        end
      end
      if (dec_valid && dec_ready) begin
        if (exp_dec_q.size() == 0) begin
          $display("TEST FAILED: unexpected Doppler decision %p", dec);
          monitor_errors++;
        end else begin
          dop_dec_t expected;
          expected = exp_dec_q.pop_front();
          dec_checks++;
          if (dec !== expected) begin
            $display("TEST FAILED: decision bin %0d got %p expected %p", expected.idx, dec,
                     expected);
            monitor_errors++;
          end
        end
      end
      if (cand_valid && cand_ready) begin
        if (exp_cand_q.size() == 0) begin
          $display("TEST FAILED: unexpected candidate %p", cand);
          monitor_errors++;
        end else begin
          cand_t expected;
          expected = exp_cand_q.pop_front();
          if (expected.cand) cand_checks++;
          else marker_checks++;
          if (cand !== expected) begin
            $display("TEST FAILED: candidate got %p expected %p", cand, expected);
            monitor_errors++;
          end
        end
      end
    end
  end

  // No transfer is accepted while the units are in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (in_ready || thr_ready || cfe_valid || dec_valid || cand_valid)) begin
      $display("TEST FAILED: handshake active in reset");
      reset_errors++;
    end
  end

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  function automatic bit all_done();
    return (stim_q.size() == 0) && (exp_cfe_q.size() == 0) && (exp_dec_q.size() == 0)
        && (exp_cand_q.size() == 0) && !in_valid && !cfe_busy && !thr_busy;
  endfunction

  task automatic clear_expectations();
    stim_q.delete();
    exp_cfe_q.delete();
    exp_dec_q.delete();
    exp_cand_q.delete();
  endtask

  task automatic run_job(input int job);
    bit          range;
    bit          one_side;
    int          lines;
    int          length;
    int          disturb;
    int unsigned trigger;
    int unsigned timeout;
    bit          full_rate;
    int          ref_cells;
    int          guard;
    cfar_cfg_t   c;
    scale_t      unused_scales[2];

    range           = 1'($urandom_range(1));
    one_side        = range && ($urandom_range(1) == 1);
    cfg             = '0;
    cfg.combine     = combine_e'($urandom_range(3));
    cfg.edge_policy = one_side ? EDGE_ONE_SIDE : EDGE_MIRRORED;
    cfg.dcfar       = random_cfar(range ? 72 : 255, 1'b0);
    cfg.rcfar       = random_cfar(range ? 72 : 72, 1'b1);
    range_pass      = range;
    cfg.cm_en       = ($urandom_range(2) != 0);
    cfg.cm_init     = ($urandom_range(3) == 0);
    cfg.cm_comb     = 2'($urandom_range(2));
    cfg.cm_wlog2    = 4'($urandom_range(1, 8));
    cfg.cm_scale    = scale_t'($urandom);
    cm_power_mask   = PowerW'($urandom);
    cm_idx_mask     = RangeW'($urandom);
    cm_invert       = 1'($urandom_range(1));
    cm_drive        = range && cfg.cm_en;
    c               = range ? cfg.rcfar : cfg.dcfar;
    unused_scales   = '{c.scale, c.edge_scale};
    ref_cells       = int'(c.ref_cells);
    guard           = int'(c.guard);
    data_style      = $urandom_range(4);

    if (!range) begin
      length = 32;
      while (length < 2 * (ref_cells + guard) + 1) length *= 2;
      if ($urandom_range(3) == 0 && length < MaxChirps) length *= 2;
    end else begin
      int w2;
      w2 = 2 * (ref_cells + guard) + 1;
      length = ($urandom_range(7) == 0) ? int'($urandom_range(w2, 1024)) :
          w2 + int'($urandom_range(0, 120));
    end
    lines = int'($urandom_range(1, 3));

    full_rate = ($urandom_range(3) == 0);
    if (full_rate) begin
      in_rate    = 100;
      gate_rate  = 100;
      ready_rate = 100;
    end else begin
      in_rate    = $urandom_range(20, 100);
      gate_rate  = $urandom_range(30, 100);
      ready_rate = $urandom_range(20, 100);
    end

    // Parameters settle before the first cell
    repeat (2) @(posedge clk_i);

    for (int line = 0; line < lines; line++) begin
      u64_t x[$];
      bit dflag[$];
      for (int j = 0; j < length; j++) begin
        x.push_back(random_cell());
        dflag.push_back(1'($urandom_range(1)));
      end
      add_line(x, dflag, range, one_side);
    end

    disturb = (job < 4) ? 0 : int'($urandom_range(9));
    trigger = accepted + $urandom_range(1, stim_q.size());
    timeout = 0;
    input_stalls = 0;

    $display(
        "job %0d: %s%s P=%0d G=%0d mode=%0d n=%0d k=%0d ke=%0d length=%0d lines=%0d rate=%0d%s%s",
        job, range ? "range" : "doppler", one_side ? " one-sided" : "", c.ref_cells, c.guard,
        c.mode, 1 << c.group_log2, c.rank, c.edge_rank, length, lines, in_rate,
        !cfg.cm_en ? "" : cfg.cm_init ? " cm-init" : $sformatf(" cm-comb=%0d", cfg.cm_comb),
        (disturb == 8) ? " flush" : (disturb == 9) ? " reset" : "");

    if (disturb >= 8) begin
      while (accepted < trigger && stim_q.size() != 0) begin
        @(posedge clk_i);
      end
      if (disturb == 8) begin
        // Flush in mid-traffic, then the units must be idle and silent
        hold = 1'b1;
        @(negedge clk_i);
        flush = 1'b1;
        clear_expectations();
        repeat ($urandom_range(1, 4)) @(negedge clk_i);
        flush = 1'b0;
        @(negedge clk_i);
        if (cfe_busy || thr_busy || cfe_valid || dec_valid || cand_valid) begin
          $display("TEST FAILED: busy or output after flush");
          errors++;
        end
        hold = 1'b0;
      end else begin
        // Reset in mid-traffic
        @(negedge clk_i);
        rst_ni = 1'b0;
        clear_expectations();
        repeat ($urandom_range(1, 4)) @(negedge clk_i);
        rst_ni = 1'b1;
      end
      return;
    end

    while (!all_done()) begin
      @(posedge clk_i);
      timeout++;
      if (timeout > 200000) begin
        $display("TEST FAILED: job %0d timed out (%0d inputs, %0d outputs left)", job,
                 stim_q.size(), exp_cfe_q.size());
        errors++;
        $finish;
      end
    end
    if (full_rate && input_stalls != 0) begin
      $display("TEST FAILED: job %0d stalled the input %0d times at full rate", job, input_stalls);
      errors++;
    end
  endtask

  int unsigned jobs;

  initial begin
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 400;
    errors = 0;
    monitor_errors = 0;
    reset_errors = 0;
    rst_ni = 1'b0;
    hold   = 1'b0;
    flush  = 1'b0;
    cfg    = '0;
    range_pass = 1'b0;
    cm_drive = 1'b0;
    cm_power_mask = '0;
    cm_idx_mask = '0;
    cm_invert = 1'b0;
    in_rate = 100;
    gate_rate = 100;
    ready_rate = 100;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int job = 0; job < jobs; job++) begin
      run_job(job);
    end

    $display("checked %0d statistics, %0d Doppler decisions, %0d candidates, %0d row ends",
             z_checks, dec_checks, cand_checks, marker_checks);
    $display("%0d censored sums at k = p", equal_rank_checks);
    $display("%0d cells with the clutter-map term, %0d decisions changed by it", cm_checks,
             cm_changes);
    if (z_checks < 1000 || dec_checks < 100 || cand_checks < 50 || marker_checks < 10
        || cm_checks < 1000 || cm_changes < 100) begin
      $display("TEST FAILED: too few checks");
      errors++;
    end
    errors += monitor_errors + reset_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
