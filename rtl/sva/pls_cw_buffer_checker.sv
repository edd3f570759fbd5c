// One agent per slot bank per cycle, and addresses in range, for the codeword buffer.

`include "pls_defs.vh"

module pls_cw_buffer_checker #(
    parameter integer NUM_CORES = 4
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  wr_en,
    input wire [               `PLS_SLOT_W-1:0] wr_slot,
    input wire [                `PLS_COL_W-1:0] wr_col,
    input wire [                 NUM_CORES-1:0] core_rd_en,
    input wire [     `PLS_SLOT_W*NUM_CORES-1:0] core_rd_slot,
    input wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_a,
    input wire [`PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_b,
    input wire                                  chk_rd_en,
    input wire [               `PLS_SLOT_W-1:0] chk_rd_slot,
    input wire [                `PLS_COL_W-1:0] chk_rd_col,
    input wire                                  out_rd_en,
    input wire [               `PLS_SLOT_W-1:0] out_rd_slot,
    input wire [                `PLS_COL_W-1:0] out_rd_col
);

  `include "pls_code_table.vh"

  // AGENTS PER SLOT BANK
  reg     [2:0] agents  [0:2*`PLS_SLOTS-1];
  reg           addr_ok;
  integer       ram;
  integer       core;

  always @(*) begin
    for (ram = 0; ram < 2 * `PLS_SLOTS; ram = ram + 1) begin
      agents[ram] = 3'd0;
    end
    addr_ok = 1'b1;
    if (wr_en) begin
      agents[{wr_slot, pls_col_bank(wr_col)}] = agents[{wr_slot, pls_col_bank(wr_col)}] + 3'd1;
      addr_ok = addr_ok && (wr_col < `PLS_COLS);
    end
    if (chk_rd_en) begin
      agents[{chk_rd_slot, pls_col_bank(chk_rd_col)}] =
          agents[{chk_rd_slot, pls_col_bank(chk_rd_col)}] + 3'd1;
      addr_ok = addr_ok && (chk_rd_col < `PLS_COLS);
    end
    if (out_rd_en) begin
      agents[{out_rd_slot, pls_col_bank(out_rd_col)}] =
          agents[{out_rd_slot, pls_col_bank(out_rd_col)}] + 3'd1;
      addr_ok = addr_ok && (out_rd_col < `PLS_COLS);
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (core_rd_en[core]) begin
        agents[{
          core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0
        }] = agents[{core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0}] + 3'd1;
        agents[{
          core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1
        }] = agents[{core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1}] + 3'd1;
        addr_ok = addr_ok &&
            (core_rd_addr_a[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] < `PLS_BANK_COLS) &&
            (core_rd_addr_b[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] < `PLS_BANK_COLS);
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2 * `PLS_SLOTS; bank = bank + 1) begin : g_bank
      a_one_agent :
      assert property (@(posedge clk) disable iff (!rst_n) agents[bank] <= 3'd1);
    end
  endgenerate

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) addr_ok);

endmodule

bind pls_cw_buffer pls_cw_buffer_checker #(
    .NUM_CORES(NUM_CORES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_slot(wr_slot),
    .wr_col(wr_col),
    .core_rd_en(core_rd_en),
    .core_rd_slot(core_rd_slot),
    .core_rd_addr_a(core_rd_addr_a),
    .core_rd_addr_b(core_rd_addr_b),
    .chk_rd_en(chk_rd_en),
    .chk_rd_slot(chk_rd_slot),
    .chk_rd_col(chk_rd_col),
    .out_rd_en(out_rd_en),
    .out_rd_slot(out_rd_slot),
    .out_rd_col(out_rd_col)
);
