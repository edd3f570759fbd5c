// Convergence monitor with the clean-layer run, the iteration limit and the syndrome-weight stall.

`include "pls_defs.vh"

module pls_core_monitor (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire                         fmt,
    input  wire [      `PLS_ITER_W-1:0] max_iter,
    input  wire [     `PLS_STALL_W-1:0] stall_iters,
    input  wire                         pair_valid,
    input  wire                         pair_last,         // last pair of its layer
    input  wire                         pair_iter_end,     // last pair of the last layer
    input  wire                         pair_flip,         // a hard decision of the pair flipped
    input  wire                         pair_parity_zero,  // phase-1 parity of the layer is zero
    input  wire                         weight_valid,
    input  wire [                  8:0] weight_count,
    output wire                         stop,
    output wire [    `PLS_REASON_W-1:0] stop_reason,
    output wire [`PLS_LAYERS_RUN_W-1:0] stop_layers
);

  localparam integer WEIGHT_W = 13;  // sum over 16 layers of up to 256 checks
  localparam integer CLEAN_LAST_INT = `PLS_LAYERS - 1;
  localparam integer CLEAN_LAST_2K_INT = `PLS_LAYERS_2K - 1;
  localparam [4:0] CLEAN_LAST = CLEAN_LAST_INT[4:0];
  localparam [4:0] CLEAN_LAST_2K = CLEAN_LAST_2K_INT[4:0];

  reg                          flip_seen_reg;
  reg  [                  4:0] clean_run_reg;
  reg  [      `PLS_ITER_W-1:0] iter_reg;
  reg  [     `PLS_STALL_W-1:0] stall_run_reg;
  reg  [         WEIGHT_W-1:0] weight_sum_reg;
  reg  [         WEIGHT_W-1:0] weight_prev_reg;
  reg  [`PLS_LAYERS_RUN_W-1:0] layers_reg;

  wire                         layer_end;
  wire                         layer_clean;
  wire [                  4:0] clean_run_next;
  wire                         clean_run_full;
  wire                         converged;
  wire [      `PLS_ITER_W-1:0] iter_limit;
  wire                         limit_hit;
  wire                         weight_same;
  wire [     `PLS_STALL_W-1:0] stall_run_next;
  wire                         stall_hit;

  // LAYER DECISION
  // A full pass is as many clean layers in a row as the code has layers. The run length is
  // compared apart from the flip of the pair, which arrives late.
  assign layer_end = pair_valid && pair_last;
  assign layer_clean = pair_parity_zero && !flip_seen_reg && !pair_flip;
  assign clean_run_next = layer_clean ? clean_run_reg + 5'd1 : 5'd0;
  assign clean_run_full = clean_run_reg == ((fmt == `PLS_FMT_2K) ? CLEAN_LAST_2K : CLEAN_LAST);
  assign converged = layer_clean && clean_run_full;

  // ITERATION DECISION
  // MAX_ITER of zero runs one iteration.
  assign iter_limit     = (max_iter == {`PLS_ITER_W{1'b0}}) ? {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1} : max_iter;
  assign limit_hit = pair_iter_end && iter_reg == iter_limit;
  assign weight_same = weight_sum_reg == weight_prev_reg;
  assign stall_run_next = !weight_same ? {`PLS_STALL_W{1'b0}}
      : (stall_run_reg == {`PLS_STALL_W{1'b1}}) ? stall_run_reg : stall_run_reg + 1'b1;
  assign stall_hit = pair_iter_end && iter_reg != {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1}
      && stall_iters != {`PLS_STALL_W{1'b0}} && stall_run_next == stall_iters;

  assign stop = layer_end && (converged || limit_hit || stall_hit);
  assign stop_reason = converged ? `PLS_STOP_CONVERGED : limit_hit ? `PLS_STOP_MAX_ITER : `PLS_STOP_STALL;
  assign stop_layers = layers_reg + 1'b1;

  // STATE
  always @(posedge clk) begin
    if (!rst_n || start) begin
      flip_seen_reg   <= 1'b0;
      clean_run_reg   <= 5'd0;
      iter_reg        <= {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1};
      stall_run_reg   <= {`PLS_STALL_W{1'b0}};
      weight_sum_reg  <= {WEIGHT_W{1'b0}};
      weight_prev_reg <= {WEIGHT_W{1'b0}};
      layers_reg      <= {`PLS_LAYERS_RUN_W{1'b0}};
    end else begin
      if (pair_valid) begin
        flip_seen_reg <= !pair_last && (flip_seen_reg || pair_flip);
      end

      if (layer_end) begin
        clean_run_reg <= clean_run_next;
        layers_reg    <= layers_reg + 1'b1;
      end

      if (layer_end && pair_iter_end) begin
        iter_reg        <= iter_reg + 1'b1;
        weight_prev_reg <= weight_sum_reg;
        weight_sum_reg  <= {WEIGHT_W{1'b0}};
        if (iter_reg != {{(`PLS_ITER_W - 1) {1'b0}}, 1'b1}) begin
          stall_run_reg <= stall_run_next;
        end
      end else if (weight_valid) begin
        weight_sum_reg <= weight_sum_reg + {{(WEIGHT_W - 9) {1'b0}}, weight_count};
      end
    end
  end

endmodule
