// Job state table of the recovery sequencer with its write-back register and forwarding.

`include "pls_defs.vh"
`include "pls_seq_row.vh"

module pls_seq_state (
    input wire clk,
    input wire rst_n,

    // READ IN E0
    input wire                  e0_load,
    input wire [`PLS_TAG_W-1:0] e0_tag,

    // ROW IN E1
    input  wire                  e1_valid,
    input  wire                  e1_active,
    input  wire                  hold,
    input  wire [`PLS_TAG_W-1:0] e1_tag,
    output reg  [`PLS_ROW_W-1:0] job_cur,

    // WRITE-BACK IN E2
    input  wire                  nx_we,
    input  wire [`PLS_ROW_W-1:0] nx_job,
    output reg  [`PLS_TAG_W-1:0] e2_tag_reg,
    output reg  [`PLS_ROW_W-1:0] e2_job_reg
);

  // The state is written back from E2. E1 takes the newest copy from E2, from the value it
  // captured while held, from the write of the cycle before, or from the table, in that order.
  reg                   e2_we_reg;
  reg                   w_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`PLS_TAG_W-1:0] w_tag_reg;  // watched by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [`PLS_ROW_W-1:0] w_job_reg;
  reg                   cap_valid_reg;
  reg  [`PLS_ROW_W-1:0] cap_job_reg;
  wire [`PLS_ROW_W-1:0] job_rd_data;
  wire                  job_rd_en;

  // A read of the entry being written is left out and served by the write-back copy.
  assign job_rd_en = e0_load && !(e2_we_reg && e2_tag_reg == e0_tag);

  pls_ram_1r1w #(
      .WIDTH (`PLS_ROW_W),
      .DEPTH (`PLS_TAGS),
      .ADDR_W(`PLS_TAG_W)
  ) u_job_table (
      .clk    (clk),
      .wr_en  (e2_we_reg),
      .wr_addr(e2_tag_reg),
      .wr_data(e2_job_reg),
      .rd_en  (job_rd_en),
      .rd_addr(e0_tag),
      .rd_data(job_rd_data)
  );

  // The tag compares of the copy select are made a cycle ahead, against E1's next tag.
  wire [`PLS_TAG_W-1:0] e1_next_tag = e0_load ? e0_tag : e1_tag;
  reg                   e2_same_tag_reg;
  reg                   w_same_tag_reg;

  always @(posedge clk) begin
    e2_same_tag_reg <= e1_tag == e1_next_tag;
    w_same_tag_reg  <= e2_tag_reg == e1_next_tag;
  end

  always @* begin
    if (e2_we_reg && e2_same_tag_reg) begin
      job_cur = e2_job_reg;
    end else if (cap_valid_reg) begin
      job_cur = cap_job_reg;
    end else if (w_valid_reg && w_same_tag_reg) begin
      job_cur = w_job_reg;
    end else begin
      job_cur = job_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg   <= 1'b0;
      cap_valid_reg <= 1'b0;
    end else begin
      w_valid_reg   <= e2_we_reg;
      cap_valid_reg <= e1_valid && hold;
    end
  end

  always @(posedge clk) begin
    w_tag_reg   <= e2_tag_reg;
    w_job_reg   <= e2_job_reg;
    cap_job_reg <= job_cur;
  end

  // WRITE-BACK REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      e2_we_reg <= 1'b0;
    end else begin
      e2_we_reg <= e1_active && nx_we;
    end
  end

  always @(posedge clk) begin
    e2_tag_reg <= e1_tag;
    e2_job_reg <= nx_job;
  end

endmodule
