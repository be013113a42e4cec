// =============================================================================
// tb_bfp.sv : block-floating-point encode and decode against the model
// =============================================================================

module tb_bfp;
  import eu_pkg::*;
  import eu_bfp_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" pure function int unsigned eu_bfp_encode(
    input int unsigned even,
    input int unsigned odd
  );
  import "DPI-C" pure function int unsigned eu_bfp_decode(
    input int unsigned word,
    input int unsigned odd
  );

  localparam int unsigned RandomBlocks = 200000;
  localparam int unsigned WordsPerCode = 2000;
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned Codes = 16;
  localparam int unsigned ExpoMax = 9;

  // ===========================================================================
  // Tallies
  // ===========================================================================

  typedef enum int {
    GroupExponent,
    GroupTie,
    GroupSaturation,
    GroupFullScale,
    GroupZero,
    GroupRandom,
    GroupDecode,
    Groups
  } group_e;

  function automatic string group_name(input int group);
    case (group)
      GroupExponent:   return "exponent boundaries";
      GroupTie:        return "rounding ties";
      GroupSaturation: return "saturation";
      GroupFullScale:  return "-32768 and 32767";
      GroupZero:       return "all-zero blocks";
      GroupRandom:     return "random blocks";
      default:         return "decode of codes 0 to 15";
    endcase
  endfunction

  int unsigned     cases      [   Groups];
  int unsigned     mismatches [   Groups];
  int unsigned     expo_blocks[    Codes];
  int unsigned     ties_up    [ExpoMax+1];
  int unsigned     ties_down  [ExpoMax+1];
  int unsigned     saturated  [ExpoMax+1];
  int unsigned     decoded    [    Codes] [2];
  int unsigned     errors;
  longint unsigned state;
  int unsigned     block_even [        $];
  int unsigned     block_odd  [        $];
  int unsigned     block_words[        $];
  int unsigned     replayed;

  // Fixed xorshift generator, so the stimulus does not depend on the simulator seed
  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function automatic int below(input int unsigned bound);
    return int'(next_random() % bound);
  endfunction

  // Value in [-64·2^e, 64·2^e), clipped to 16 bits
  function automatic int value_at(input int unsigned expo);
    int limit = 64 <<< expo;
    int value = below(2 * limit) - limit;
    return value > 32767 ? 32767 : value;
  endfunction

  function automatic int unsigned pack(input int i, input int q);
    return (32'(q) << 16) | (32'(i) & 32'h0000_FFFF);
  endfunction

  function automatic int sample_i(input int unsigned sample);
    return $signed(sample << 16) >>> 16;
  endfunction

  function automatic void report(input group_e group, input string what);
    mismatches[group]++;
    errors++;
    if (errors <= ReportLimit) $display("ERROR: %s: %s", group_name(group), what);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check_decode(input group_e group, input int unsigned word);
    block_words.push_back(word);
    for (int unsigned odd = 0; odd < 2; odd++) begin
      cplx_t       got = bfp_decode(bfp_word_t'(word), odd[0]);
      int unsigned want = eu_bfp_decode(word, odd);
      decoded[word[3:0]][odd]++;
      if (got !== want)
        report(group, $sformatf(
               "decode of %08h bin %0d gives %08h, model %08h", word, odd, got, want));
    end
  endfunction

  function automatic void check_block(input group_e group, input int unsigned even,
                                      input int unsigned odd);
    bfp_word_t   got = bfp_encode(cplx_t'(even), cplx_t'(odd));
    int unsigned want = eu_bfp_encode(even, odd);
    block_even.push_back(even);
    block_odd.push_back(odd);
    cases[group]++;
    expo_blocks[want[3:0]]++;
    if (got !== want)
      report(group, $sformatf("encode of %08h %08h gives %08h, model %08h", even, odd, got, want));
    check_decode(group, want);
  endfunction

  // Value v in every one of the four places, the others from fill
  function automatic void check_places(input group_e group, input int value,
                                       input int unsigned fill_expo, input bit fill_zero);
    for (int place = 0; place < 4; place++) begin
      int v[4];
      for (int n = 0; n < 4; n++) v[n] = fill_zero ? 0 : value_at(fill_expo);
      v[place] = value;
      check_block(group, pack(v[0], v[1]), pack(v[2], v[3]));
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic run_exponents();
    for (int unsigned e = 0; e <= ExpoMax; e++) begin
      int top = (64 <<< e) - 1;
      if (top > 32767) top = 32767;
      check_places(GroupExponent, top, e, 1'b0);
      check_places(GroupExponent, -(64 <<< e), e, 1'b0);
      if (e > 0) begin
        check_places(GroupExponent, 64 <<< (e - 1), 0, 1'b1);
        check_places(GroupExponent, -(64 <<< (e - 1)) - 1, 0, 1'b1);
      end
      for (int n = 0; n < 200; n++) begin
        check_block(GroupExponent, pack(value_at(e), value_at(e)), pack(value_at(e), value_at(e)));
      end
    end
  endtask

  // (2m+1)·2^(e-1) lies halfway between m and m+1, so m even rounds down and m odd up
  task automatic run_ties();
    for (int unsigned e = 1; e <= ExpoMax; e++) begin
      int force_expo = 64 <<< (e - 1);
      for (int m = -64; m < 63; m++) begin
        int          tie = (2 * m + 1) <<< (e - 1);
        int unsigned word;
        if (tie > 32767 || tie < -32768) continue;
        check_places(GroupTie, tie, 0, 1'b1);
        check_block(GroupTie, pack(tie, force_expo), pack(-tie, tie));
        word = eu_bfp_encode(pack(tie, force_expo), 0);
        if (word[3:0] != 4'(e)) continue;
        if (sample_i(eu_bfp_decode(word, 0)) > tie) ties_up[e]++;
        else ties_down[e]++;
      end
    end
  endtask

  // From 63.5·2^e up, rounding reaches 64 and the mantissa saturates to 63
  task automatic run_saturation();
    for (int unsigned e = 1; e <= ExpoMax; e++) begin
      int first = 127 <<< (e - 1);
      int last = (64 <<< e) - 1;
      int v = first;
      if (last > 32767) last = 32767;
      while (v <= last) begin
        check_places(GroupSaturation, v, e, 1'b0);
        check_places(GroupSaturation, v, 0, 1'b1);
        if (sample_i(eu_bfp_decode(eu_bfp_encode(pack(v, 0), 0), 0)) == 63 <<< e) saturated[e]++;
        v += (v == first || v + 1 == last) ? 1 : 1 + below(e * 4);
      end
    end
  endtask

  task automatic run_full_scale();
    int extreme[2] = '{-32768, 32767};
    for (int a = 0; a < 2; a++) begin
      check_places(GroupFullScale, extreme[a], 0, 1'b1);
      check_places(GroupFullScale, extreme[a], ExpoMax, 1'b0);
      for (int b = 0; b < 2; b++)
      for (int c = 0; c < 2; c++) begin
        for (int d = 0; d < 2; d++) begin
          check_block(GroupFullScale, pack(extreme[a], extreme[b]), pack(extreme[c], extreme[d]));
        end
      end
    end
  endtask

  task automatic run_zero();
    check_block(GroupZero, 0, 0);
    for (int unsigned e = 0; e <= ExpoMax; e++) begin
      check_block(GroupZero, pack(0, 0), pack(value_at(e), value_at(e)));
      check_block(GroupZero, pack(value_at(e), value_at(e)), pack(0, 0));
    end
  endtask

  // Three blocks in four have a drawn exponent class, the rest raw 32-bit samples
  task automatic run_random();
    for (int unsigned n = 0; n < RandomBlocks; n++) begin
      if (n % 4 == 3) begin
        check_block(GroupRandom, next_random(), next_random());
      end else begin
        int unsigned e = int'(next_random() % (ExpoMax + 1));
        check_block(GroupRandom, pack(value_at(e), value_at(e)), pack(value_at(e), value_at(e)));
      end
    end
  endtask

  // Every exponent code, with mantissas at their ends and at random
  task automatic run_decode();
    int unsigned ends[4] = '{32'h0000_0000, 32'hFFFF_FFF0, 32'h8102_0400, 32'h7EFD_FBF0};
    for (int unsigned code = 0; code < Codes; code++) begin
      foreach (ends[n]) begin
        cases[GroupDecode]++;
        check_decode(GroupDecode, ends[n] | code);
      end
      for (int unsigned n = 0; n < WordsPerCode; n++) begin
        cases[GroupDecode]++;
        check_decode(GroupDecode, (next_random() & 32'hFFFF_FFF0) | code);
      end
    end
  endtask

  // ===========================================================================
  // Bound properties
  // ===========================================================================

  // The checker of make formal, clocked here so that its concurrent form runs
  logic      clk;
  cplx_t     check_even;
  cplx_t     check_odd;
  bfp_word_t check_word;

  eu_bfp_sva u_check (
      .clk_i (clk),
      .even_i(check_even),
      .odd_i (check_odd),
      .word_i(check_word)
  );

  // Every block and every decoded word above goes through the checker once
  task automatic run_checker();
    int unsigned cycles = block_even.size() > block_words.size() ?
        block_even.size() : block_words.size();
    clk      = 1'b0;
    replayed = 0;
    for (int unsigned n = 0; n < cycles; n++) begin
      check_even = cplx_t'(block_even[n%block_even.size()]);
      check_odd  = cplx_t'(block_odd[n%block_odd.size()]);
      check_word = bfp_word_t'(block_words[n%block_words.size()]);
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      replayed++;
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int unsigned thin;
    thin   = 0;
    state  = 64'h9E37_79B9_7F4A_7C15;
    errors = 0;

    run_exponents();
    run_ties();
    run_saturation();
    run_full_scale();
    run_zero();
    run_random();
    run_decode();
    run_checker();

    $display("%-26s %10s %10s", "Group", "Cases", "Mismatches");
    for (int g = 0; g < Groups; g++) begin
      $display("%-26s %10d %10d", group_name(g), cases[g], mismatches[g]);
    end
    $display("%-8s %10s %10s %10s %10s %10s", "Exponent", "Blocks", "Ties up", "Ties down",
             "Saturated", "Decoded");
    for (int e = 0; e < Codes; e++) begin
      automatic int up = e <= ExpoMax ? ties_up[e] : 0;
      automatic int down = e <= ExpoMax ? ties_down[e] : 0;
      automatic int sat = e <= ExpoMax ? saturated[e] : 0;
      $display("%-8d %10d %10d %10d %10d %5d/%0d", e, expo_blocks[e], up, down, sat, decoded[e][0],
               decoded[e][1]);
    end

    // A group that never reached its case is a failure, not a pass
    for (int e = 0; e < Codes; e++) begin
      if (e <= ExpoMax && expo_blocks[e] < 1000) thin++;
      if (e >= 1 && e <= ExpoMax && (ties_up[e] == 0 || ties_down[e] == 0 || saturated[e] == 0))
        thin++;
      if (decoded[e][0] < WordsPerCode || decoded[e][1] < WordsPerCode) thin++;
    end
    if (expo_blocks[10] + expo_blocks[11] + expo_blocks[12] + expo_blocks[13] + expo_blocks[14] +
        expo_blocks[15] != 0)
      thin++;
    if (cases[GroupRandom] < 100000) thin++;
    if (replayed < block_even.size() || replayed < block_words.size()) thin++;
    $display("Checker cycles: %0d (%0d blocks, %0d words)", replayed, block_even.size(),
             block_words.size());
    if (thin != 0) $display("ERROR: %0d stimulus classes missed", thin);

    if (errors == 0 && thin == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches, %0d classes missed", errors, thin);
    $finish;
  end

endmodule
