// Release checker: checks decoded codewords and sends released data out.

`include "pls_defs.vh"

module pls_release #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4
) (
    input wire clk,
    input wire rst_n,

    // RELEASE REQUESTS
    input  wire                   s_rel_valid,
    output wire                   s_rel_ready,
    input  wire [ `PLS_TAG_W-1:0] s_rel_tag,
    input  wire                   s_rel_bypass,
    input  wire [`PLS_SLOT_W-1:0] s_rel_slot,
    input  wire [`PLS_CORE_W-1:0] s_rel_core,
    input  wire                   s_rel_half,
    input  wire                   s_rel_member,

    // FINAL RELEASE OF A REBUILT CODEWORD
    input  wire                  s_frel_valid,
    output wire                  s_frel_ready,
    input  wire [`PLS_TAG_W-1:0] s_frel_tag,
    output wire                  m_fdone_valid,
    input  wire                  m_fdone_ready,
    output wire                  m_fdone_pass,

    // RELEASE DONE
    output wire                    m_rdone_valid,
    input  wire                    m_rdone_ready,
    output wire [  `PLS_TAG_W-1:0] m_rdone_tag,
    output wire                    m_rdone_pass,
    output wire [`PLS_FLIPS_W-1:0] m_rdone_flips,

    // HARD-DECISION HALF RELEASE
    output wire                   hd_free_valid,
    output wire [`PLS_CORE_W-1:0] hd_free_core,
    output wire                   hd_free_half,

    // CODEWORD BUFFER READS
    output wire                   chk_raw_rd_en,
    output wire [`PLS_SLOT_W-1:0] chk_raw_rd_slot,
    output wire [ `PLS_COL_W-1:0] chk_raw_rd_col,
    input  wire [          Z-1:0] chk_raw_rd_data,
    output wire                   out_raw_rd_en,
    output wire [`PLS_SLOT_W-1:0] out_raw_rd_slot,
    output wire [ `PLS_COL_W-1:0] out_raw_rd_col,
    input  wire [          Z-1:0] out_raw_rd_data,

    // CORE HARD-DECISION READS
    output wire [  NUM_CORES-1:0] chk_hd_rd_en,
    output wire                   chk_hd_rd_half,
    output wire [ `PLS_COL_W-1:0] chk_hd_rd_col,
    input  wire [Z*NUM_CORES-1:0] chk_hd_rd_data,
    output wire [  NUM_CORES-1:0] out_hd_rd_en,
    output wire                   out_hd_rd_half,
    output wire [ `PLS_COL_W-1:0] out_hd_rd_col,
    input  wire [Z*NUM_CORES-1:0] out_hd_rd_data,

    // REBUILD ACCUMULATOR
    output wire                  acc_rd_en,
    output wire [`PLS_COL_W-1:0] acc_rd_col,
    input  wire [         Z-1:0] acc_rd_data,
    output wire                  acc_xor_en,
    output wire [`PLS_COL_W-1:0] acc_xor_col,
    output wire [         Z-1:0] acc_xor_data,

    // DECODED DATA OUT
    output wire                  m_data_tvalid,
    input  wire                  m_data_tready,
    output wire [         Z-1:0] m_data_tdata,
    output wire                  m_data_tlast,
    output wire [`PLS_TAG_W-1:0] m_data_tid,
    output wire [`PLS_TAG_W-1:0] m_data_tuser
);

  // REQUEST SPLIT
  // Ready follows the kind of the request at the port, so a bypass release never waits
  // behind decoded codewords queued for the check engine.
  wire check_can_take;
  wire bypass_can_take;
  wire rel_take = s_rel_valid && s_rel_ready;

  // A final release goes to the check queue ahead of a decoded one in the same cycle.
  wire frel_take = s_frel_valid && s_frel_ready;
  wire check_push = frel_take || (rel_take && !s_rel_bypass);

  assign s_rel_ready  = s_rel_bypass ? bypass_can_take : check_can_take && !s_frel_valid;
  assign s_frel_ready = check_can_take;

  // CHECK ENGINE
  wire                    verdict_valid;
  wire                    verdict_ready;
  wire                    verdict_pass;
  wire [  `PLS_TAG_W-1:0] verdict_tag;
  wire [ `PLS_CORE_W-1:0] verdict_core;
  wire                    verdict_half;
  wire                    verdict_member;
  wire                    verdict_final;
  wire [`PLS_FLIPS_W-1:0] verdict_flips;
  wire                    chk_acc_rd_en;
  wire [  `PLS_COL_W-1:0] chk_acc_rd_col;
  wire                    out_acc_rd_en;
  wire                    out_acc_xor_en;
  wire [  `PLS_COL_W-1:0] out_acc_rd_col;

  pls_release_check #(
      .Z(Z),
      .NUM_CORES(NUM_CORES)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .req_push(check_push),
      .req_can_take(check_can_take),
      .req_tag(frel_take ? s_frel_tag : s_rel_tag),
      .req_slot(s_rel_slot),
      .req_core(s_rel_core),
      .req_half(s_rel_half),
      .req_member(!frel_take && s_rel_member),
      .req_final(frel_take),
      .raw_rd_en(chk_raw_rd_en),
      .raw_rd_slot(chk_raw_rd_slot),
      .raw_rd_col(chk_raw_rd_col),
      .raw_rd_data(chk_raw_rd_data),
      .hd_rd_en(chk_hd_rd_en),
      .hd_rd_half(chk_hd_rd_half),
      .hd_rd_col(chk_hd_rd_col),
      .hd_rd_data(chk_hd_rd_data),
      .acc_rd_en(chk_acc_rd_en),
      .acc_rd_col(chk_acc_rd_col),
      .acc_rd_data(acc_rd_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict_pass(verdict_pass),
      .verdict_tag(verdict_tag),
      .verdict_core(verdict_core),
      .verdict_half(verdict_half),
      .verdict_member(verdict_member),
      .verdict_final(verdict_final),
      .verdict_flips(verdict_flips)
  );

  // The two engines read the accumulator only for the final release, one after the other.
  assign acc_rd_en  = rst_n && (chk_acc_rd_en || out_acc_rd_en);
  assign acc_rd_col = chk_acc_rd_en ? chk_acc_rd_col : out_acc_rd_col;
  assign acc_xor_en = rst_n && out_acc_xor_en;

  // OUTPUT ENGINE
  wire                    decoded_can_take;
  wire                    last_presented;
  wire                    retire_valid;
  wire                    retire_final;
  wire [  `PLS_TAG_W-1:0] retire_tag;
  wire                    retire_bypass;
  wire [ `PLS_CORE_W-1:0] retire_core;
  wire                    retire_half;
  wire [`PLS_FLIPS_W-1:0] retire_flips;
  reg                     rdone_valid_reg;
  reg                     fdone_valid_reg;
  wire                    member_done_valid;
  wire                    member_done_ready;
  wire [  `PLS_TAG_W-1:0] member_done_tag;
  wire                    member_done_bypass;
  wire [ `PLS_CORE_W-1:0] member_done_core;
  wire                    member_done_half;
  wire [`PLS_FLIPS_W-1:0] member_done_flips;

  wire                    fail_take;
  wire                    final_fail_take;
  wire                    pass_take = verdict_valid && verdict_pass && decoded_can_take;

  pls_release_out #(
      .Z(Z),
      .NUM_CORES(NUM_CORES)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .bypass_push(rel_take && s_rel_bypass),
      .bypass_can_take(bypass_can_take),
      .bypass_tag(s_rel_tag),
      .bypass_slot(s_rel_slot),
      .bypass_member(s_rel_member),
      .decoded_push(pass_take),
      .decoded_can_take(decoded_can_take),
      .decoded_tag(verdict_tag),
      .decoded_core(verdict_core),
      .decoded_half(verdict_half),
      .decoded_member(verdict_member),
      .decoded_final(verdict_final),
      .decoded_flips(verdict_flips),
      .raw_rd_en(out_raw_rd_en),
      .raw_rd_slot(out_raw_rd_slot),
      .raw_rd_col(out_raw_rd_col),
      .raw_rd_data(out_raw_rd_data),
      .hd_rd_en(out_hd_rd_en),
      .hd_rd_half(out_hd_rd_half),
      .hd_rd_col(out_hd_rd_col),
      .hd_rd_data(out_hd_rd_data),
      .acc_rd_en(out_acc_rd_en),
      .acc_rd_col(out_acc_rd_col),
      .acc_rd_data(acc_rd_data),
      .acc_xor_en(out_acc_xor_en),
      .acc_xor_col(acc_xor_col),
      .acc_xor_data(acc_xor_data),
      .m_data_tvalid(m_data_tvalid),
      .m_data_tready(m_data_tready),
      .m_data_tdata(m_data_tdata),
      .m_data_tlast(m_data_tlast),
      .m_data_tid(m_data_tid),
      .m_data_tuser(m_data_tuser),
      .allow_last(!rdone_valid_reg),
      .allow_final_last(!fdone_valid_reg),
      .last_presented(last_presented),
      .retire_valid(retire_valid),
      .retire_final(retire_final),
      .retire_tag(retire_tag),
      .retire_bypass(retire_bypass),
      .retire_core(retire_core),
      .retire_half(retire_half),
      .retire_flips(retire_flips),
      .member_done_valid(member_done_valid),
      .member_done_ready(member_done_ready),
      .member_done_tag(member_done_tag),
      .member_done_bypass(member_done_bypass),
      .member_done_core(member_done_core),
      .member_done_half(member_done_half),
      .member_done_flips(member_done_flips)
  );

  // RELEASE DONE
  // A last beat is shown only while the done register is empty, and a member report or a
  // failed check takes the register only when no last beat is shown. The data stream therefore
  // never drops a valid beat, and one register holds every kind of report.
  reg  [  `PLS_TAG_W-1:0] rdone_tag_reg;
  reg                     rdone_pass_reg;
  reg  [`PLS_FLIPS_W-1:0] rdone_flips_reg;

  wire                    data_retire = retire_valid && !retire_final;
  wire                    report_free = !rdone_valid_reg && !last_presented;
  wire                    member_take = member_done_valid && report_free;

  assign member_done_ready = report_free;
  assign fail_take = verdict_valid && !verdict_pass && !verdict_final && report_free
      && !member_done_valid;
  assign final_fail_take = verdict_valid && !verdict_pass && verdict_final && !fdone_valid_reg;
  assign verdict_ready = verdict_pass ? decoded_can_take
      : verdict_final ? final_fail_take : fail_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdone_valid_reg <= 1'b0;
    end else if (data_retire || member_take || fail_take) begin
      rdone_valid_reg <= 1'b1;
    end else if (m_rdone_ready) begin
      rdone_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (data_retire) begin
      rdone_tag_reg   <= retire_tag;
      rdone_pass_reg  <= 1'b1;
      rdone_flips_reg <= retire_bypass ? {`PLS_FLIPS_W{1'b0}} : retire_flips;
    end else if (member_take) begin
      rdone_tag_reg   <= member_done_tag;
      rdone_pass_reg  <= 1'b1;
      rdone_flips_reg <= member_done_bypass ? {`PLS_FLIPS_W{1'b0}} : member_done_flips;
    end else if (fail_take) begin
      rdone_tag_reg   <= verdict_tag;
      rdone_pass_reg  <= 1'b0;
      rdone_flips_reg <= verdict_flips;
    end
  end

  assign m_rdone_valid = rdone_valid_reg && rst_n;
  assign m_rdone_tag   = rdone_tag_reg;
  assign m_rdone_pass  = rdone_pass_reg;
  assign m_rdone_flips = rdone_flips_reg;

  // FINAL DONE
  wire final_retire = retire_valid && retire_final;
  reg  fdone_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fdone_valid_reg <= 1'b0;
    end else if (final_retire || final_fail_take) begin
      fdone_valid_reg <= 1'b1;
    end else if (m_fdone_ready) begin
      fdone_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (final_retire) begin
      fdone_pass_reg <= 1'b1;
    end else if (final_fail_take) begin
      fdone_pass_reg <= 1'b0;
    end
  end

  assign m_fdone_valid = fdone_valid_reg && rst_n;
  assign m_fdone_pass  = fdone_pass_reg;

  // HALF RELEASE
  reg                   hd_free_valid_reg;
  reg [`PLS_CORE_W-1:0] hd_free_core_reg;
  reg                   hd_free_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_free_valid_reg <= 1'b0;
    end else begin
      hd_free_valid_reg <= (data_retire && !retire_bypass) || (member_take && !member_done_bypass)
          || fail_take;
    end
  end

  always @(posedge clk) begin
    if (data_retire) begin
      hd_free_core_reg <= retire_core;
      hd_free_half_reg <= retire_half;
    end else if (member_take) begin
      hd_free_core_reg <= member_done_core;
      hd_free_half_reg <= member_done_half;
    end else if (fail_take) begin
      hd_free_core_reg <= verdict_core;
      hd_free_half_reg <= verdict_half;
    end
  end

  assign hd_free_valid = hd_free_valid_reg && rst_n;
  assign hd_free_core  = hd_free_core_reg;
  assign hd_free_half  = hd_free_half_reg;

endmodule
