// Slot bank and soft-plane ownership rules of the codeword buffer.

`include "pls_defs.vh"

module pls_cw_buffer_checker #(
    parameter integer NUM_CORES  = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   wr_en,
    input wire [                `PLS_SLOT_W-1:0] wr_slot,
    input wire [                 `PLS_COL_W-1:0] wr_col,
    input wire                                   plane_wr_en,
    input wire                                   plane_wr_set,
    input wire [               `PLS_SENSE_W-1:0] plane_wr_sense,
    input wire [                 `PLS_COL_W-1:0] plane_wr_col,
    input wire [                  NUM_CORES-1:0] core_rd_en,
    input wire [      `PLS_SLOT_W*NUM_CORES-1:0] core_rd_slot,
    input wire [                  NUM_CORES-1:0] core_rd_soft,
    input wire [                  NUM_CORES-1:0] core_rd_set,
    input wire [ `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_a,
    input wire [ `PLS_BANK_ADDR_W*NUM_CORES-1:0] core_rd_addr_b,
    input wire [                 BF_ENGINES-1:0] bf_rd_en,
    input wire [     `PLS_SLOT_W*BF_ENGINES-1:0] bf_rd_slot,
    input wire [`PLS_BANK_ADDR_W*BF_ENGINES-1:0] bf_rd_addr,
    input wire                                   chk_rd_en,
    input wire [                `PLS_SLOT_W-1:0] chk_rd_slot,
    input wire [                 `PLS_COL_W-1:0] chk_rd_col,
    input wire                                   out_rd_en,
    input wire [                `PLS_SLOT_W-1:0] out_rd_slot,
    input wire [                 `PLS_COL_W-1:0] out_rd_col
);

  // RESET HISTORY
  // The edge that ends a reset cycle is disabled by the reset sampled before it, because
  // the simulator reads the disable condition after the edge.
  logic [0:0] rst_n_past;
  always @(posedge clk) rst_n_past <= rst_n;

  // The block's reset register holds no value before the first clock edge, so nothing is
  // checked at that edge.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  `include "pls_code_table.vh"

  // AGENTS PER SLOT BANK
  // A soft read takes its bins from the planes and uses no slot bank.
`ifdef PLS_NO_SOFT
  wire [NUM_CORES-1:0] soft_built = {NUM_CORES{1'b0}};
`else
  wire [NUM_CORES-1:0] soft_built = core_rd_soft;
`endif
  reg     [3:0] agents  [0:2*`PLS_SLOTS-1];
  reg           addr_ok;
  integer       ram;
  integer       core;
  integer       engine;

  always @(*) begin
    for (ram = 0; ram < 2 * `PLS_SLOTS; ram = ram + 1) begin
      agents[ram] = 4'd0;
    end
    addr_ok = 1'b1;
    if (wr_en) begin
      agents[{wr_slot, pls_col_bank(wr_col)}] = agents[{wr_slot, pls_col_bank(wr_col)}] + 4'd1;
      addr_ok = addr_ok && (wr_col < `PLS_COLS);
    end
    if (chk_rd_en) begin
      agents[{chk_rd_slot, pls_col_bank(chk_rd_col)}] =
          agents[{chk_rd_slot, pls_col_bank(chk_rd_col)}] + 4'd1;
      addr_ok = addr_ok && (chk_rd_col < `PLS_COLS);
    end
    if (out_rd_en) begin
      agents[{out_rd_slot, pls_col_bank(out_rd_col)}] =
          agents[{out_rd_slot, pls_col_bank(out_rd_col)}] + 4'd1;
      addr_ok = addr_ok && (out_rd_col < `PLS_COLS);
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (core_rd_en[core] && !soft_built[core]) begin
        agents[{
          core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0
        }] = agents[{core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0}] + 4'd1;
        agents[{
          core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1
        }] = agents[{core_rd_slot[core*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1}] + 4'd1;
        addr_ok = addr_ok &&
            (core_rd_addr_a[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] < `PLS_BANK_COLS) &&
            (core_rd_addr_b[core*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] < `PLS_BANK_COLS);
      end
    end

    // A BF engine read takes both banks of its slot.
    for (engine = 0; engine < BF_ENGINES; engine = engine + 1) begin
      if (bf_rd_en[engine]) begin
        agents[{
          bf_rd_slot[engine*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0
        }] = agents[{bf_rd_slot[engine*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b0}] + 4'd1;
        agents[{
          bf_rd_slot[engine*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1
        }] = agents[{bf_rd_slot[engine*`PLS_SLOT_W+:`PLS_SLOT_W], 1'b1}] + 4'd1;
        addr_ok = addr_ok &&
            (bf_rd_addr[engine*`PLS_BANK_ADDR_W+:`PLS_BANK_ADDR_W] < `PLS_BANK_COLS);
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2 * `PLS_SLOTS; bank = bank + 1) begin : g_bank
      a_one_agent :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) agents[bank] <= 4'd1);
    end
  endgenerate

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) addr_ok);

`ifndef PLS_NO_SOFT
  // SOFT PLANE SETS
  // A set loads from its sense-0 first beat to its sense-6 last beat, and a core may read it
  // only once it is loaded and the assembler has written that last beat. The buffer does not
  // see the format, so the last column of a load is the last one that sense 0 wrote (72 for
  // a 2 KiB codeword, 145 for a 4 KiB one).
  localparam [`PLS_COL_W-1:0] LAST_COL = `PLS_COLS - 1;
  localparam [`PLS_SENSE_W-1:0] LAST_SENSE = `PLS_SENSE_W'd6;

  reg [`PLS_SOFT_SETS-1:0] loading_reg;
  reg [`PLS_SOFT_SETS-1:0] loaded_reg;
  reg [`PLS_SOFT_SETS-1:0] recent_reg;
  reg [`PLS_SENSE_W-1:0] sense_reg[0:`PLS_SOFT_SETS-1];
  reg [`PLS_COL_W-1:0] load_last_col_reg[0:`PLS_SOFT_SETS-1];
  reg [`PLS_SOFT_SETS-1:0] beat_to_set;
  reg [`PLS_SOFT_SETS-1:0] core_to_set;
  reg [`PLS_SOFT_SETS-1:0] core_twice;
  integer set;

  wire packet_first = plane_wr_en && plane_wr_col == {`PLS_COL_W{1'b0}};
  wire load_end = plane_wr_en && plane_wr_col == load_last_col_reg[plane_wr_set]
      && plane_wr_sense == LAST_SENSE;

  always @(*) begin
    core_to_set = {`PLS_SOFT_SETS{1'b0}};
    core_twice  = {`PLS_SOFT_SETS{1'b0}};
    for (set = 0; set < `PLS_SOFT_SETS; set = set + 1) begin
      beat_to_set[set] = plane_wr_en && plane_wr_set == set;
    end
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      if (core_rd_en[core] && core_rd_soft[core]) begin
        core_twice[core_rd_set[core]]  = core_twice[core_rd_set[core]] | core_to_set[core_rd_set[core]];
        core_to_set[core_rd_set[core]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg <= {`PLS_SOFT_SETS{1'b0}};
      loaded_reg  <= {`PLS_SOFT_SETS{1'b0}};
      recent_reg  <= {`PLS_SOFT_SETS{1'b0}};
    end else begin
      recent_reg <= beat_to_set;
      if (packet_first && plane_wr_sense == {`PLS_SENSE_W{1'b0}}) begin
        loading_reg[plane_wr_set] <= 1'b1;
        loaded_reg[plane_wr_set]  <= 1'b0;
      end else if (load_end) begin
        loading_reg[plane_wr_set] <= 1'b0;
        loaded_reg[plane_wr_set]  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (packet_first) begin
      sense_reg[plane_wr_set] <= plane_wr_sense;
    end
    if (plane_wr_en && plane_wr_sense == {`PLS_SENSE_W{1'b0}}) begin
      load_last_col_reg[plane_wr_set] <= plane_wr_col;
    end
  end

  // Senses 1 to 6 add to a set that sense 0 opened, in order, so no bin exceeds 7.
  a_plane_add_to_loading_set :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      plane_wr_en && plane_wr_sense != 0 |-> loading_reg[plane_wr_set]);

  a_plane_sense_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      packet_first && plane_wr_sense != 0 |-> sense_reg[plane_wr_set] + 1'b1 == plane_wr_sense);

  a_plane_sense_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
      plane_wr_en |-> plane_wr_sense <= LAST_SENSE && plane_wr_col <= LAST_COL);

  genvar set_index;
  generate
    for (set_index = 0; set_index < `PLS_SOFT_SETS; set_index = set_index + 1) begin : g_set
      a_core_reads_loaded_set :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          core_to_set[set_index] |-> loaded_reg[set_index] && !loading_reg[set_index]);

      a_core_read_after_last_write :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          core_to_set[set_index] |-> !beat_to_set[set_index] && !recent_reg[set_index]);

      a_one_core_per_set :
      assert property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started) !core_twice[set_index]);

      c_read_while_other_loads :
      cover property (@(posedge clk) disable iff (!rst_n || !rst_n_past[0] || !started)
          core_to_set[set_index] && beat_to_set[1-set_index]);
    end
  endgenerate
`endif

endmodule

bind pls_cw_buffer pls_cw_buffer_checker #(
    .NUM_CORES (NUM_CORES),
    .BF_ENGINES(BF_ENGINES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_slot(wr_slot),
    .wr_col(wr_col),
    .plane_wr_en(plane_wr_en),
    .plane_wr_set(plane_wr_set),
    .plane_wr_sense(plane_wr_sense),
    .plane_wr_col(plane_wr_col),
    .core_rd_en(core_rd_en),
    .core_rd_slot(core_rd_slot),
    .core_rd_soft(core_rd_soft),
    .core_rd_set(core_rd_set),
    .core_rd_addr_a(core_rd_addr_a),
    .core_rd_addr_b(core_rd_addr_b),
    .bf_rd_en(bf_rd_en),
    .bf_rd_slot(bf_rd_slot),
    .bf_rd_addr(bf_rd_addr),
    .chk_rd_en(chk_rd_en),
    .chk_rd_slot(chk_rd_slot),
    .chk_rd_col(chk_rd_col),
    .out_rd_en(out_rd_en),
    .out_rd_slot(out_rd_slot),
    .out_rd_col(out_rd_col)
);
