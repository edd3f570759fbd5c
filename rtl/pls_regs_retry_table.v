// Retry table storage with the sequencer read port and the register-file access port.

`include "pls_defs.vh"

module pls_regs_retry_table (
    input wire clk,
    input wire rst_n,

    // REGISTER FILE WRITES
    input wire                       stage_en,
    input wire [ `PLS_RT_WORD_W-1:0] stage_data,
    input wire                       ext_stage_en,
    input wire                       ext_stage_word,  // 0 levels 8 to 11, 1 levels 12 to 15
    input wire                       commit_en,
    input wire [`PLS_RT_INDEX_W-1:0] commit_index,
    input wire [`PLS_RT_WORD1_W-1:0] commit_data,

    // REGISTER FILE READS
    input  wire                       axi_rd_req,
    input  wire [`PLS_RT_INDEX_W-1:0] axi_rd_index,
    output wire                       axi_rd_grant,
    output wire [`PLS_RT_ENTRY_W-1:0] axi_rd_data,

    // SEQUENCER READS
    input  wire                      rt_rd_en,
    input  wire [  `PLS_CLASS_W-1:0] rt_rd_class,
    input  wire [  `PLS_ENTRY_W-1:0] rt_rd_entry,
    output wire [`PLS_OFFSETS_W-1:0] rt_rd_offsets,
    output wire [  `PLS_CLASS_W-1:0] rt_rd_rclass
);

  localparam integer ENTRY_W = `PLS_RT_ENTRY_W;
  localparam integer ENTRIES = `PLS_CLASSES * `PLS_ENTRIES;
  localparam integer INDEX_W = `PLS_RT_INDEX_W;
  localparam integer WORD_W = `PLS_RT_WORD_W;

  // STAGED WORDS
  // The word-1 write clears the extension staging as it stores the entry, so an entry written
  // without extension words gets zero levels 8 to 15. The word-0 staging keeps its value.
  reg [WORD_W-1:0] stage_reg;
  reg [WORD_W-1:0] ext_stage_low_reg;  // levels 8 to 11
  reg [WORD_W-1:0] ext_stage_high_reg;  // levels 12 to 15

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {WORD_W{1'b0}};
      ext_stage_low_reg <= {WORD_W{1'b0}};
      ext_stage_high_reg <= {WORD_W{1'b0}};
    end else begin
      if (stage_en) begin
        stage_reg <= stage_data;
      end
      if (commit_en) begin
        ext_stage_low_reg  <= {WORD_W{1'b0}};
        ext_stage_high_reg <= {WORD_W{1'b0}};
      end else if (ext_stage_en && !ext_stage_word) begin
        ext_stage_low_reg <= stage_data;
      end else if (ext_stage_en && ext_stage_word) begin
        ext_stage_high_reg <= stage_data;
      end
    end
  end

  // ENTRY AS STORED
  wire [ENTRY_W-1:0] commit_entry;

  assign commit_entry = {
    commit_data[`PLS_RT_WORD1_LEVELS_W+:`PLS_CLASS_W],
    ext_stage_high_reg,
    ext_stage_low_reg,
    commit_data[`PLS_RT_WORD1_LEVELS_W-1:0],
    stage_reg
  };

  // ENTRY VALID BITS
  // The RAM is not cleared by reset. An entry reads as zero until it is first written.
  reg [ENTRIES-1:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {ENTRIES{1'b0}};
    end else if (commit_en) begin
      written_reg[commit_index] <= 1'b1;
    end
  end

  // READ PORT SHARING
  // The sequencer always has the read port. A register read waits for a cycle with no sequencer
  // read and no commit, so it never reads an entry while it is written.
  wire [INDEX_W-1:0] seq_index;
  wire               seq_collide;
  wire               ram_rd_en;
  wire [INDEX_W-1:0] ram_rd_index;
  wire [ENTRY_W-1:0] ram_rd_data;

  assign seq_index = {rt_rd_class, rt_rd_entry};
  assign seq_collide = rt_rd_en && commit_en && (commit_index == seq_index);
  assign axi_rd_grant = axi_rd_req && !rt_rd_en && !commit_en;
  assign ram_rd_en = (rt_rd_en && !seq_collide) || axi_rd_grant;
  assign ram_rd_index = rt_rd_en ? seq_index : axi_rd_index;

  // The write enable is held off in reset, so the RAM is never written from unknown state
  // before the first reset edge.
  pls_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (ENTRIES),
      .ADDR_W(INDEX_W)
  ) u_ram (
      .clk(clk),
      .wr_en(rst_n && commit_en),
      .wr_addr(commit_index),
      .wr_data(commit_entry),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_index),
      .rd_data(ram_rd_data)
  );

  // READ RESULT
  // A sequencer read of the entry being committed returns the new entry.
  reg                seq_fresh_reg;
  reg                seq_bypass_reg;
  reg                read_written_reg;
  reg  [ENTRY_W-1:0] bypass_entry_reg;
  reg  [ENTRY_W-1:0] seq_hold_reg;

  wire [ENTRY_W-1:0] ram_entry;
  wire [ENTRY_W-1:0] seq_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_fresh_reg <= 1'b0;
      seq_bypass_reg <= 1'b0;
      read_written_reg <= 1'b0;
      seq_hold_reg <= {ENTRY_W{1'b0}};
    end else begin
      seq_fresh_reg  <= rt_rd_en;
      seq_bypass_reg <= seq_collide;
      if (ram_rd_en) begin
        read_written_reg <= written_reg[ram_rd_index];
      end
      if (seq_fresh_reg) begin
        seq_hold_reg <= seq_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_collide) begin
      bypass_entry_reg <= commit_entry;
    end
  end

  assign ram_entry = read_written_reg ? ram_rd_data : {ENTRY_W{1'b0}};
  assign seq_entry = seq_bypass_reg ? bypass_entry_reg : ram_entry;
  assign axi_rd_data = ram_entry;

  assign {rt_rd_rclass, rt_rd_offsets} = seq_fresh_reg ? seq_entry : seq_hold_reg;

endmodule
