// Bit-flipping decoder engine with three result buffers.

`include "pls_defs.vh"

module pls_bf_engine #(
    parameter integer Z = 256
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // DECODE REQUESTS
    input  wire                           s_req_valid,
    output wire                           s_req_ready,
    input  wire [         `PLS_TAG_W-1:0] s_req_tag,
    input  wire [        `PLS_SLOT_W-1:0] s_req_slot,
    input  wire [     `PLS_BF_ITER_W-1:0] s_req_max_iter,
    input  wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w4,
    input  wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w3,
    input  wire [`PLS_BF_THRESHOLD_W-1:0] s_req_threshold_w2,
    input  wire                           s_req_fmt,
    // DECODE RESULTS
    output wire                           m_res_valid,
    output wire [         `PLS_TAG_W-1:0] m_res_tag,
    output wire                           m_res_converged,
    output wire [      `PLS_BF_BUF_W-1:0] m_res_buffer,
    output wire [     `PLS_BF_ITER_W-1:0] m_res_iterations,
    // CODEWORD BUFFER READS
    output wire                           ch_rd_en,
    output wire [        `PLS_SLOT_W-1:0] ch_rd_slot,
    output wire [   `PLS_BANK_ADDR_W-1:0] ch_rd_addr,
    input  wire [                  Z-1:0] ch_rd_bits_a,
    input  wire [                  Z-1:0] ch_rd_bits_b,
    // RESULT READS
    input  wire                           chk_rd_en,
    input  wire [      `PLS_BF_BUF_W-1:0] chk_rd_buffer,
    input  wire [         `PLS_COL_W-1:0] chk_rd_col,
    output wire [                  Z-1:0] chk_rd_data,
    input  wire                           out_rd_en,
    input  wire [      `PLS_BF_BUF_W-1:0] out_rd_buffer,
    input  wire [         `PLS_COL_W-1:0] out_rd_col,
    output wire [                  Z-1:0] out_rd_data,
    // BUFFER RELEASE
    input  wire                           buf_free_valid,
    input  wire [      `PLS_BF_BUF_W-1:0] buf_free_buffer,
    // OBSERVATION
    output wire                           busy,
    output wire                           idle_no_buffer
);

  wire [`PLS_BF_BUF_W-1:0] active_buffer;
  wire [     Z/64*256-1:0] s1_row_select;
  wire [      Z/64*64-1:0] s1_coarse;
  wire [      Z/64*64-1:0] s2_fine;
  wire [              3:0] s2_rd_en;
  wire [              5:0] s2_rd_addr;
  wire                     s3_load;
  wire [              3:0] s3_mask;
  wire [             11:0] s3_threshold;
  wire [      Z/64*64-1:0] s4_coarse;
  wire [      Z/64*64-1:0] s5_fine;
  wire [     Z/64*256-1:0] s5_row_hit;
  wire                     s5_commit;
  wire [              3:0] s5_decision_wr_en;
  wire [              3:0] s5_channel_wr_en;
  wire [              5:0] s5_wr_addr;
  wire                     synd_clear;
  wire [             15:0] row_zero;
  wire [         16*Z-1:0] edge_rows;
  wire [         16*Z-1:0] commit_rows;
  wire [          4*Z-1:0] eng_decision;
  wire [          4*Z-1:0] eng_channel;
  wire [          4*Z-1:0] write_data;

  // CONTROL
  pls_bf_ctrl #(
      .Z(Z)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_tag(s_req_tag),
      .s_req_slot(s_req_slot),
      .s_req_max_iter(s_req_max_iter),
      .s_req_threshold_w4(s_req_threshold_w4),
      .s_req_threshold_w3(s_req_threshold_w3),
      .s_req_threshold_w2(s_req_threshold_w2),
      .s_req_fmt(s_req_fmt),
      .m_res_valid(m_res_valid),
      .m_res_tag(m_res_tag),
      .m_res_converged(m_res_converged),
      .m_res_buffer(m_res_buffer),
      .m_res_iterations(m_res_iterations),
      .ch_rd_en(ch_rd_en),
      .ch_rd_slot(ch_rd_slot),
      .ch_rd_addr(ch_rd_addr),
      .buf_free_valid(buf_free_valid),
      .buf_free_buffer(buf_free_buffer),
      .active_buffer(active_buffer),
      .s1_row_select(s1_row_select),
      .s1_coarse(s1_coarse),
      .s2_fine(s2_fine),
      .s2_rd_en(s2_rd_en),
      .s2_rd_addr(s2_rd_addr),
      .s3_load(s3_load),
      .s3_mask(s3_mask),
      .s3_threshold(s3_threshold),
      .s4_coarse(s4_coarse),
      .s5_fine(s5_fine),
      .s5_row_hit(s5_row_hit),
      .s5_commit(s5_commit),
      .s5_decision_wr_en(s5_decision_wr_en),
      .s5_channel_wr_en(s5_channel_wr_en),
      .s5_wr_addr(s5_wr_addr),
      .synd_clear(synd_clear),
      .row_zero(row_zero),
      .busy(busy),
      .idle_no_buffer(idle_no_buffer)
  );

  // SYNDROME
  pls_bf_synd #(
      .Z(Z)
  ) u_synd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(synd_clear),
      .row_select(s1_row_select),
      .edge_rows(edge_rows),
      .commit(s5_commit),
      .commit_rows(commit_rows),
      .row_zero(row_zero)
  );

  // FLIP DATAPATH
  pls_bf_flip #(
      .Z(Z)
  ) u_flip (
      .clk(clk),
      .edge_rows(edge_rows),
      .s1_coarse(s1_coarse),
      .s2_fine(s2_fine),
      .s3_load(s3_load),
      .s3_mask(s3_mask),
      .s3_threshold(s3_threshold),
      .s3_decision(eng_decision),
      .s3_channel(eng_channel),
      .load_bits_a(ch_rd_bits_a),
      .load_bits_b(ch_rd_bits_b),
      .s4_coarse(s4_coarse),
      .s5_fine(s5_fine),
      .s5_row_hit(s5_row_hit),
      .commit_rows(commit_rows),
      .write_data(write_data)
  );

  // STORES
  pls_bf_store #(
      .Z(Z)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .active_buffer(active_buffer),
      .eng_rd_en(s2_rd_en),
      .eng_rd_addr(s2_rd_addr),
      .eng_decision(eng_decision),
      .eng_channel(eng_channel),
      .decision_wr_en(s5_decision_wr_en),
      .channel_wr_en(s5_channel_wr_en),
      .wr_addr(s5_wr_addr),
      .wr_data(write_data),
      .chk_rd_en(chk_rd_en),
      .chk_rd_buffer(chk_rd_buffer),
      .chk_rd_col(chk_rd_col),
      .chk_rd_data(chk_rd_data),
      .out_rd_en(out_rd_en),
      .out_rd_buffer(out_rd_buffer),
      .out_rd_col(out_rd_col),
      .out_rd_data(out_rd_data)
  );

endmodule
