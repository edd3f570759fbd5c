// Sticky retry entries per die, one table for TLC jobs and one for QLC jobs.

`include "pls_defs.vh"

module pls_regs_sticky (
    input wire clk,
    input wire rst_n,

    // FIRMWARE WRITE
    input wire                    fw_wr_en,
    input wire                    fw_wr_mode,
    input wire [  `PLS_DIE_W-1:0] fw_wr_die,
    input wire [`PLS_ENTRY_W-1:0] fw_wr_entry,

    // SEQUENCER WRITE
    input wire                    hw_wr_en,
    input wire                    hw_wr_mode,
    input wire [  `PLS_DIE_W-1:0] hw_wr_die,
    input wire [`PLS_ENTRY_W-1:0] hw_wr_entry,

    // TABLES
    output reg [`PLS_DIES*`PLS_ENTRY_W-1:0] tlc_table_reg,
    output reg [`PLS_DIES*`PLS_ENTRY_W-1:0] qlc_table_reg,
    output reg [`PLS_DIES*`PLS_ENTRY_W-1:0] tlc_table_written,
    output reg [`PLS_DIES*`PLS_ENTRY_W-1:0] qlc_table_written
);

  wire fw_tlc = fw_wr_en && (fw_wr_mode == `PLS_MODE_TLC);
  wire fw_qlc = fw_wr_en && (fw_wr_mode == `PLS_MODE_QLC);
  wire hw_tlc = hw_wr_en && (hw_wr_mode == `PLS_MODE_TLC);
  wire hw_qlc = hw_wr_en && (hw_wr_mode == `PLS_MODE_QLC);

  // TABLE REGISTERS
  // The sequencer's write comes last, so it wins a firmware write of the same die in its own
  // table. A firmware write to the other table in that cycle still takes effect.
  always @(posedge clk) begin
    if (!rst_n) begin
      tlc_table_reg <= {(`PLS_DIES * `PLS_ENTRY_W) {1'b0}};
      qlc_table_reg <= {(`PLS_DIES * `PLS_ENTRY_W) {1'b0}};
    end else begin
      if (fw_tlc) begin
        tlc_table_reg[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= fw_wr_entry;
      end
      if (hw_tlc) begin
        tlc_table_reg[hw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= hw_wr_entry;
      end
      if (fw_qlc) begin
        qlc_table_reg[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= fw_wr_entry;
      end
      if (hw_qlc) begin
        qlc_table_reg[hw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] <= hw_wr_entry;
      end
    end
  end

  // TABLES AS WRITTEN
  // The sequencer samples the start entry in the cycle of its event, so a firmware write shows
  // in the cycle in which it takes effect.
  always @(*) begin
    tlc_table_written = tlc_table_reg;
    qlc_table_written = qlc_table_reg;
    if (fw_tlc) begin
      tlc_table_written[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] = fw_wr_entry;
    end
    if (fw_qlc) begin
      qlc_table_written[fw_wr_die*`PLS_ENTRY_W+:`PLS_ENTRY_W] = fw_wr_entry;
    end
  end

endmodule
