// =============================================================================
// eu_rd_pack.sv : read data lane packing per client
// =============================================================================

`include "eu_assert.svh"

// Each client keeps up to three elements that did not fill an output beat,
// because bursts of different clients interleave inside one run or gather.

module eu_rd_pack
  import eu_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  logic     [ AxiDataW-1:0] in_data_i,
    input  logic     [          1:0] in_lane_i,
    input  logic     [          2:0] in_count_i,
    input  logic     [RdClientW-1:0] in_client_i,
    input  logic                     in_group_end_i,
    input  logic                     in_cmd_last_i,
    input  logic                     in_err_i,
    output logic     [RdClients-1:0] data_valid_o,
    output rd_beat_t                 data_o,
    output logic                     busy_o
);

  localparam int unsigned ElemW = 32;
  localparam int unsigned HeldMax = BeatElems - 1;
  localparam int unsigned TotalW = 3;

  // ===========================================================================
  // Held elements
  // ===========================================================================

  logic [    ElemW-1:0] held_data_q    [RdClients] [HeldMax];
  logic [          1:0] held_count_q   [RdClients];
  logic [RdClients-1:0] held_err_q;

  logic                 spill_q;
  logic [RdClientW-1:0] spill_client_q;
  logic                 spill_last_q;

  logic [          1:0] held;
  logic [    ElemW-1:0] held_elem      [  HeldMax];
  logic                 held_err;
  logic [          1:0] shift;
  logic [    ElemW-1:0] rotated        [BeatElems];
  logic [   TotalW-1:0] total;
  logic                 full;
  logic                 emit;
  logic                 spill;
  logic                 take;

  assign in_ready_o = !spill_q;
  assign take       = in_valid_i && !spill_q && !flush_i;
  assign held       = held_count_q[in_client_i];
  assign held_err   = held_err_q[in_client_i] && (held != '0);
  assign shift      = in_lane_i - held;
  assign total      = TotalW'(held) + in_count_i;
  assign full       = (total >= TotalW'(BeatElems));
  assign emit       = full || in_group_end_i;
  assign spill      = in_group_end_i && (total > TotalW'(BeatElems));

  for (genvar slot = 0; slot < HeldMax; slot++) begin : gen_held
    assign held_elem[slot] = held_data_q[in_client_i][slot];
  end

  // ===========================================================================
  // Lane rotation
  // ===========================================================================

  // Output lane j takes input lane j + lane - held (mod 4). The elements left
  // over after a full output beat land in the same lanes of the rotation.

  for (genvar lane = 0; lane < BeatElems; lane++) begin : gen_rotate
    logic [1:0] source;
    assign source        = 2'(lane) + shift;
    assign rotated[lane] = in_data_i[ElemW*source+:ElemW];
  end

  // ===========================================================================
  // Held element update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int client = 0; client < RdClients; client++) begin
        held_count_q[client] <= '0;
      end
      held_err_q     <= '0;
      spill_q        <= 1'b0;
      spill_client_q <= '0;
      spill_last_q   <= 1'b0;
    end else if (flush_i) begin
      for (int client = 0; client < RdClients; client++) begin
        held_count_q[client] <= '0;
      end
      held_err_q <= '0;
      spill_q    <= 1'b0;
    end else if (spill_q) begin
      held_count_q[spill_client_q] <= '0;
      spill_q                      <= 1'b0;
    end else if (take) begin
      if (spill) begin
        held_count_q[in_client_i] <= 2'(total - TotalW'(BeatElems));
        spill_q                   <= 1'b1;
        spill_client_q            <= in_client_i;
        spill_last_q              <= in_cmd_last_i;
      end else if (in_group_end_i) begin
        held_count_q[in_client_i] <= '0;
      end else if (full) begin
        held_count_q[in_client_i] <= 2'(total - TotalW'(BeatElems));
      end else begin
        held_count_q[in_client_i] <= 2'(total);
      end

      held_err_q[in_client_i] <= in_err_i || (held_err && !full);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int slot = 0; slot < HeldMax; slot++) begin
        if (full || (2'(slot) >= held)) begin
          held_data_q[in_client_i][slot] <= rotated[slot];
        end
      end
    end
  end

  // ===========================================================================
  // Output beat
  // ===========================================================================

  logic     [RdClients-1:0] data_valid_q;
  rd_beat_t                 data_q;
  logic     [BeatElems-1:0] total_mask;
  logic     [BeatElems-1:0] spill_mask;

  always_comb begin
    total_mask = '0;
    spill_mask = '0;
    for (int lane = 0; lane < BeatElems; lane++) begin
      total_mask[lane] = (TotalW'(lane) < total);
      spill_mask[lane] = (2'(lane) < held_count_q[spill_client_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
    end else if (flush_i) begin
      data_valid_q <= '0;
    end else if (spill_q) begin
      data_valid_q <= RdClients'(1) << spill_client_q;
    end else if (take && emit) begin
      data_valid_q <= RdClients'(1) << in_client_i;
    end else begin
      data_valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_q) begin
      for (int lane = 0; lane < HeldMax; lane++) begin
        data_q.data[ElemW*lane+:ElemW] <= held_data_q[spill_client_q][lane];
      end
      data_q.data[ElemW*HeldMax+:ElemW] <= '0;
      data_q.mask <= spill_mask;
      data_q.last <= spill_last_q;
      data_q.err <= held_err_q[spill_client_q];
    end else if (take && emit) begin
      for (int lane = 0; lane < HeldMax; lane++) begin
        data_q.data[ElemW*lane+:ElemW] <= (2'(lane) < held) ? held_elem[lane] : rotated[lane];
      end
      data_q.data[ElemW*HeldMax+:ElemW] <= rotated[HeldMax];
      data_q.mask <= total_mask;
      data_q.last <= in_cmd_last_i && in_group_end_i && !spill;
      data_q.err <= held_err || in_err_i;
    end
  end

  assign data_valid_o = data_valid_q;
  assign data_o       = data_q;

  always_comb begin
    busy_o = spill_q || (data_valid_q != '0);
    for (int client = 0; client < RdClients; client++) begin
      busy_o = busy_o || (held_count_q[client] != '0);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `EU_ASSERT(data_one_client, $onehot0(data_valid_o))
  `EU_ASSERT(count_in_range, in_valid_i |-> (in_count_i != '0) && (in_count_i <= 3'(BeatElems)))
  `EU_ASSERT(lanes_in_beat, in_valid_i |-> (32'(in_lane_i) + 32'(in_count_i) <= BeatElems))
  `EU_ASSERT(client_in_range, in_valid_i |-> (32'(in_client_i) < RdClients))
  `EU_ASSERT(spill_holds_input, spill_q && in_valid_i && !flush_i |=> in_valid_i)
  `EU_ASSERT(spill_single_cycle, spill_q |=> !spill_q)
  `EU_ASSERT(mask_contiguous,
             (data_valid_o != '0) |-> (data_o.mask inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
  `EU_ASSERT(partial_ends_group, (data_valid_o != '0) && (data_o.mask != 4'b1111) |-> $past
                                 (spill_q || in_group_end_i))

endmodule
