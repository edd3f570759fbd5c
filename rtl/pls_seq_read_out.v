// Read request queue of the recovery sequencer with the retry-table and descriptor lookups.

`include "pls_defs.vh"

module pls_seq_read_out (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta,
    input wire [`PLS_OFFSET_W-1:0] cfg_soft_delta_qlc,

    // READS FROM THE ENGINE
    input wire                    s_valid,
    input wire [  `PLS_TAG_W-1:0] s_tag,
    input wire [  `PLS_GEN_W-1:0] s_gen,
    input wire [`PLS_ENTRY_W-1:0] s_entry,
    input wire [`PLS_CLASS_W-1:0] s_class,
    input wire                    s_soft,
    input wire                    s_member,
    input wire [  `PLS_DIE_W-1:0] s_die,     // member die

    // TABLE LOOKUPS
    output wire                      rt_rd_en,
    output wire [  `PLS_CLASS_W-1:0] rt_rd_class,
    output wire [  `PLS_ENTRY_W-1:0] rt_rd_entry,
    input  wire [`PLS_OFFSETS_W-1:0] rt_rd_offsets,
    input  wire [  `PLS_CLASS_W-1:0] rt_rd_rclass,
    output wire [    `PLS_TAG_W-1:0] lookup_tag,
    input  wire [    `PLS_DIE_W-1:0] lookup_die,
    input  wire [  `PLS_BLOCK_W-1:0] lookup_block,
    input  wire [   `PLS_PAGE_W-1:0] lookup_page,
    input  wire [     `PLS_CW_W-1:0] lookup_cw,
    input  wire                      lookup_mode,
    input  wire                      lookup_fmt,

    // RETRY CLASS OF THE READ
    output wire                    rclass_valid,
    output wire [  `PLS_TAG_W-1:0] rclass_tag,
    output wire [`PLS_CLASS_W-1:0] rclass_value,

    // READ REQUESTS
    output wire                      m_rd_valid,
    input  wire                      m_rd_ready,
    output wire [    `PLS_RID_W-1:0] m_rd_id,
    output reg  [    `PLS_DIE_W-1:0] m_rd_die,
    output reg  [  `PLS_BLOCK_W-1:0] m_rd_block,
    output reg  [   `PLS_PAGE_W-1:0] m_rd_page,
    output reg  [     `PLS_CW_W-1:0] m_rd_cw,
    output reg                       m_rd_soft,
    output reg  [ `PLS_OFFSET_W-1:0] m_rd_soft_delta,
    output reg  [`PLS_OFFSETS_W-1:0] m_rd_offsets,
    output reg                       m_rd_mode,
    output reg                       m_rd_fmt,

    // TIMER START
    output wire                  start_valid,
    output wire [`PLS_TAG_W-1:0] start_tag,
    output wire [`PLS_GEN_W-1:0] start_gen
);

  // One entry per tag is enough, because a job never has two reads outstanding.
  localparam integer QUEUE_DEPTH = `PLS_TAGS;
  localparam integer QUEUE_ADDR_W = `PLS_TAG_W;
  localparam integer EXT_LEVELS_W = `PLS_OFFSETS_W - `PLS_TLC_OFFSETS_W;
  localparam integer QUEUE_W = `PLS_TAG_W + `PLS_GEN_W + `PLS_ENTRY_W + `PLS_CLASS_W + 1 + 1
      + `PLS_DIE_W;

  wire                    queue_valid;
  wire                    queue_pop;
  wire [     QUEUE_W-1:0] queue_data;
  wire [  `PLS_TAG_W-1:0] head_tag;
  wire [  `PLS_GEN_W-1:0] head_gen;
  wire [`PLS_ENTRY_W-1:0] head_entry;
  wire [`PLS_CLASS_W-1:0] head_class;
  wire                    head_soft;
  wire                    head_member;
  wire [  `PLS_DIE_W-1:0] head_die;
  reg                     p1_valid_reg;
  reg  [  `PLS_TAG_W-1:0] p1_tag_reg;
  reg  [  `PLS_GEN_W-1:0] p1_gen_reg;
  reg                     p1_soft_reg;
  reg                     p1_member_reg;
  reg  [  `PLS_DIE_W-1:0] p1_die_reg;
  reg                     out_valid_reg;
  reg  [  `PLS_TAG_W-1:0] out_tag_reg;
  reg  [  `PLS_GEN_W-1:0] out_gen_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  QUEUE_ADDR_W:0] queue_level;  // watched by the bound checker
  wire                    queue_s_ready;  // never low, one entry per tag
  /* verilator lint_on UNUSEDSIGNAL */

  pls_seq_fifo #(
      .WIDTH (QUEUE_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(queue_s_ready),
      .s_data ({s_tag, s_gen, s_entry, s_class, s_soft, s_member, s_die}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .level  (queue_level)
  );

  assign {head_tag, head_gen, head_entry, head_class, head_soft, head_member, head_die} = queue_data;

  // LOOKUP STAGE
  // A request leaves the queue only when the output register is free by the next cycle.
  assign queue_pop = queue_valid && !p1_valid_reg && (!out_valid_reg || m_rd_ready);
  assign rt_rd_en = queue_pop;
  assign rt_rd_class = head_class;
  assign rt_rd_entry = head_entry;
  // The descriptor store reads every cycle, so its address is kept known while the queue is
  // empty and the head register has never been filled.
  assign lookup_tag = queue_valid ? head_tag : {`PLS_TAG_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= queue_pop;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      p1_tag_reg <= head_tag;
      p1_gen_reg <= head_gen;
      p1_soft_reg <= head_soft;
      p1_member_reg <= head_member;
      p1_die_reg <= head_die;
    end
  end

  assign rclass_valid = p1_valid_reg;
  assign rclass_tag   = p1_tag_reg;
  assign rclass_value = rt_rd_rclass;

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (p1_valid_reg) begin
      out_valid_reg <= 1'b1;
    end else if (m_rd_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      out_tag_reg <= p1_tag_reg;
      out_gen_reg <= p1_gen_reg;
      m_rd_die <= p1_member_reg ? p1_die_reg : lookup_die;
      m_rd_block <= lookup_block;
      m_rd_page <= lookup_page;
      m_rd_cw <= lookup_cw;
      m_rd_soft <= p1_soft_reg;
      m_rd_soft_delta <= !p1_soft_reg ? {`PLS_OFFSET_W{1'b0}}
          : lookup_mode ? cfg_soft_delta_qlc : cfg_soft_delta;
      m_rd_mode <= lookup_mode;
      m_rd_fmt <= lookup_fmt;
      m_rd_offsets <= {
        rt_rd_offsets[`PLS_OFFSETS_W-1:`PLS_TLC_OFFSETS_W] & {EXT_LEVELS_W{lookup_mode}},
        rt_rd_offsets[`PLS_TLC_OFFSETS_W-1:0]
      };
    end
  end

  assign m_rd_valid  = rst_n && out_valid_reg;
  assign m_rd_id     = {out_gen_reg, out_tag_reg};
  assign start_valid = m_rd_valid && m_rd_ready;
  assign start_tag   = out_tag_reg;
  assign start_gen   = out_gen_reg;

endmodule
