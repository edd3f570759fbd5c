// Release checker: checks decoded codewords and sends released data out.

`include "pls_defs.vh"

module pls_release #(
    parameter integer Z = 256,
    parameter integer NUM_CORES = 4,
    parameter integer BF_ENGINES = 2
) (
    input wire clk,
    input wire rst_n,

    // DECODED RELEASE REQUESTS
    input  wire                   s_rel_valid,
    output wire                   s_rel_ready,
    input  wire [ `PLS_TAG_W-1:0] s_rel_tag,
    input  wire [`PLS_SLOT_W-1:0] s_rel_slot,
    input  wire [`PLS_CORE_W-1:0] s_rel_core,
    input  wire                   s_rel_half,
    input  wire                   s_rel_member,
    input  wire                   s_rel_fmt,

    // RELEASES AS READ
    input  wire                   s_byp_valid,
    output wire                   s_byp_ready,
    input  wire [ `PLS_TAG_W-1:0] s_byp_tag,
    input  wire [`PLS_SLOT_W-1:0] s_byp_slot,
    input  wire                   s_byp_member,
    input  wire                   s_byp_fmt,

    // BF RELEASE REQUESTS
    input  wire                        s_brel_valid,
    output wire                        s_brel_ready,
    input  wire [      `PLS_TAG_W-1:0] s_brel_tag,
    input  wire [     `PLS_SLOT_W-1:0] s_brel_slot,
    input  wire [`PLS_BF_ENGINE_W-1:0] s_brel_engine,
    input  wire [   `PLS_BF_BUF_W-1:0] s_brel_buffer,
    input  wire                        s_brel_fmt,

    // BF CHECK VERDICTS
    output wire                  m_bver_valid,
    output wire [`PLS_TAG_W-1:0] m_bver_tag,
    output wire                  m_bver_pass,

    // FINAL RELEASE OF A REBUILT CODEWORD
    input  wire                  s_frel_valid,
    output wire                  s_frel_ready,
    input  wire [`PLS_TAG_W-1:0] s_frel_tag,
    input  wire                  s_frel_fmt,
    output wire                  m_fdone_valid,
    input  wire                  m_fdone_ready,
    output wire                  m_fdone_pass,

    // RELEASE DONE
    output wire                    m_rdone_valid,
    input  wire                    m_rdone_ready,
    output wire [  `PLS_TAG_W-1:0] m_rdone_tag,
    output wire                    m_rdone_pass,
    output wire [`PLS_FLIPS_W-1:0] m_rdone_flips,
    output wire                    m_rdone_fmt,

    // HARD-DECISION HALF RELEASE
    output wire                   hd_free_valid,
    output wire [`PLS_CORE_W-1:0] hd_free_core,
    output wire                   hd_free_half,

    // BF RESULT BUFFER RELEASE
    output wire                        bf_free_valid,
    output wire [`PLS_BF_ENGINE_W-1:0] bf_free_engine,
    output wire [   `PLS_BF_BUF_W-1:0] bf_free_buffer,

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

    // BF RESULT READS
    output wire [   BF_ENGINES-1:0] chk_bf_rd_en,
    output wire [`PLS_BF_BUF_W-1:0] chk_bf_rd_buffer,
    output wire [   `PLS_COL_W-1:0] chk_bf_rd_col,
    input  wire [Z*BF_ENGINES-1:0] chk_bf_rd_data,
    output wire [   BF_ENGINES-1:0] out_bf_rd_en,
    output wire [`PLS_BF_BUF_W-1:0] out_bf_rd_buffer,
    output wire [   `PLS_COL_W-1:0] out_bf_rd_col,
    input  wire [Z*BF_ENGINES-1:0] out_bf_rd_data,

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

  localparam integer STORE_W = `PLS_BF_BUF_W;
  localparam integer DECODER_W = 1 + `PLS_CORE_W + STORE_W;
  localparam integer BF_BIT = DECODER_W - 1;

  // REQUEST PORTS
  // A release as read has its own port, ready on room in the output engine alone, so it never
  // waits for the check engine nor behind a decoded release.
  wire check_can_take;
  wire bypass_can_take;
  wire rel_take = s_rel_valid && s_rel_ready;
  wire byp_take = s_byp_valid && s_byp_ready;
  wire brel_take = s_brel_valid && s_brel_ready;
  wire frel_take = s_frel_valid && s_frel_ready;

  assign s_byp_ready = bypass_can_take;

  // CHECK QUEUE ORDER
  // The check queue takes one request a cycle, a final release first. Between a BF result and
  // a decoded codeword of the sequencer the class not taken last goes first, so neither waits
  // behind more than one request of the other.
  wire check_push = frel_take || brel_take || rel_take;
  reg  bf_turn_reg;  // BF goes first when both wait

  assign s_frel_ready = check_can_take;
  assign s_brel_ready = check_can_take && !s_frel_valid && (bf_turn_reg || !s_rel_valid);
  assign s_rel_ready  = check_can_take && !s_frel_valid && (!bf_turn_reg || !s_brel_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      bf_turn_reg <= 1'b1;
    end else if (brel_take) begin
      bf_turn_reg <= 1'b0;
    end else if (rel_take) begin
      bf_turn_reg <= 1'b1;
    end
  end

  wire [DECODER_W-1:0] rel_decoder = {1'b0, s_rel_core, {(STORE_W - 1) {1'b0}}, s_rel_half};
  wire [DECODER_W-1:0] brel_decoder = {
    1'b1, {(`PLS_CORE_W - `PLS_BF_ENGINE_W) {1'b0}}, s_brel_engine, s_brel_buffer
  };

  // CHECK ENGINE
  wire verdict_valid;
  wire verdict_ready;
  wire verdict_pass;
  wire [`PLS_TAG_W-1:0] verdict_tag;
  wire [DECODER_W-1:0] verdict_decoder;
  wire verdict_member;
  wire verdict_final;
  wire verdict_fmt;
  wire [`PLS_FLIPS_W-1:0] verdict_flips;
  wire chk_acc_rd_en;
  wire [`PLS_COL_W-1:0] chk_acc_rd_col;
  wire out_acc_rd_en;
  wire out_acc_xor_en;
  wire [`PLS_COL_W-1:0] out_acc_rd_col;

  pls_release_check #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .req_push(check_push),
      .req_can_take(check_can_take),
      .req_tag(frel_take ? s_frel_tag : brel_take ? s_brel_tag : s_rel_tag),
      .req_slot(brel_take ? s_brel_slot : s_rel_slot),
      .req_decoder(brel_take ? brel_decoder : rel_decoder),
      .req_member(!frel_take && !brel_take && s_rel_member),
      .req_final(frel_take),
      .req_fmt(frel_take ? s_frel_fmt : brel_take ? s_brel_fmt : s_rel_fmt),
      .raw_rd_en(chk_raw_rd_en),
      .raw_rd_slot(chk_raw_rd_slot),
      .raw_rd_col(chk_raw_rd_col),
      .raw_rd_data(chk_raw_rd_data),
      .hd_rd_en(chk_hd_rd_en),
      .hd_rd_half(chk_hd_rd_half),
      .hd_rd_col(chk_hd_rd_col),
      .hd_rd_data(chk_hd_rd_data),
      .bf_rd_en(chk_bf_rd_en),
      .bf_rd_buffer(chk_bf_rd_buffer),
      .bf_rd_col(chk_bf_rd_col),
      .bf_rd_data(chk_bf_rd_data),
      .acc_rd_en(chk_acc_rd_en),
      .acc_rd_col(chk_acc_rd_col),
      .acc_rd_data(acc_rd_data),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict_pass(verdict_pass),
      .verdict_tag(verdict_tag),
      .verdict_decoder(verdict_decoder),
      .verdict_member(verdict_member),
      .verdict_final(verdict_final),
      .verdict_fmt(verdict_fmt),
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
  wire [   DECODER_W-1:0] retire_decoder;
  wire                    retire_fmt;
  wire [`PLS_FLIPS_W-1:0] retire_flips;
  reg                     rdone_valid_reg;
  reg                     fdone_valid_reg;
  wire                    member_done_valid;
  wire                    member_done_ready;
  wire [  `PLS_TAG_W-1:0] member_done_tag;
  wire                    member_done_bypass;
  wire [ `PLS_CORE_W-1:0] member_done_core;
  wire                    member_done_half;
  wire                    member_done_fmt;
  wire [`PLS_FLIPS_W-1:0] member_done_flips;

  wire                    fail_take;
  wire                    final_fail_take;
  wire                    bf_fail_take;
  wire                    pass_take = verdict_valid && verdict_pass && decoded_can_take;

  pls_release_out #(
      .Z(Z),
      .NUM_CORES(NUM_CORES),
      .BF_ENGINES(BF_ENGINES)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .bypass_push(byp_take),
      .bypass_can_take(bypass_can_take),
      .bypass_tag(s_byp_tag),
      .bypass_slot(s_byp_slot),
      .bypass_member(s_byp_member),
      .bypass_fmt(s_byp_fmt),
      .decoded_push(pass_take),
      .decoded_can_take(decoded_can_take),
      .decoded_tag(verdict_tag),
      .decoded_decoder(verdict_decoder),
      .decoded_member(verdict_member),
      .decoded_final(verdict_final),
      .decoded_fmt(verdict_fmt),
      .decoded_flips(verdict_flips),
      .raw_rd_en(out_raw_rd_en),
      .raw_rd_slot(out_raw_rd_slot),
      .raw_rd_col(out_raw_rd_col),
      .raw_rd_data(out_raw_rd_data),
      .hd_rd_en(out_hd_rd_en),
      .hd_rd_half(out_hd_rd_half),
      .hd_rd_col(out_hd_rd_col),
      .hd_rd_data(out_hd_rd_data),
      .bf_rd_en(out_bf_rd_en),
      .bf_rd_buffer(out_bf_rd_buffer),
      .bf_rd_col(out_bf_rd_col),
      .bf_rd_data(out_bf_rd_data),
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
      .retire_decoder(retire_decoder),
      .retire_fmt(retire_fmt),
      .retire_flips(retire_flips),
      .member_done_valid(member_done_valid),
      .member_done_ready(member_done_ready),
      .member_done_tag(member_done_tag),
      .member_done_bypass(member_done_bypass),
      .member_done_core(member_done_core),
      .member_done_half(member_done_half),
      .member_done_fmt(member_done_fmt),
      .member_done_flips(member_done_flips)
  );

  // RELEASE DONE
  // A last beat is shown only while the done register is empty, and a member report or a
  // failed check takes the register only when no last beat is shown. The data stream therefore
  // never drops a valid beat, and one register holds every kind of report.
  reg  [  `PLS_TAG_W-1:0] rdone_tag_reg;
  reg                     rdone_pass_reg;
  reg  [`PLS_FLIPS_W-1:0] rdone_flips_reg;
  reg                     rdone_fmt_reg;

  wire                    data_retire = retire_valid && !retire_final;
  wire                    report_free = !rdone_valid_reg && !last_presented;
  wire                    member_take = member_done_valid && report_free;
  wire                    verdict_bf = verdict_decoder[BF_BIT];
  wire                    retire_bf = retire_decoder[BF_BIT];

  // A failed BF check reports to the dispatcher only, and waits while a BF last beat is shown
  // so that its buffer free never meets the one of a BF packet's retirement.
  assign member_done_ready = report_free;
  assign fail_take = verdict_valid && !verdict_pass && !verdict_final && !verdict_bf
      && report_free && !member_done_valid;
  assign bf_fail_take = verdict_valid && !verdict_pass && verdict_bf
      && !(last_presented && retire_bf);
  assign final_fail_take = verdict_valid && !verdict_pass && verdict_final && !fdone_valid_reg;
  assign verdict_ready = verdict_pass ? decoded_can_take
      : verdict_final ? final_fail_take : verdict_bf ? bf_fail_take : fail_take;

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
      rdone_fmt_reg   <= retire_fmt;
    end else if (member_take) begin
      rdone_tag_reg   <= member_done_tag;
      rdone_pass_reg  <= 1'b1;
      rdone_flips_reg <= member_done_bypass ? {`PLS_FLIPS_W{1'b0}} : member_done_flips;
      rdone_fmt_reg   <= member_done_fmt;
    end else if (fail_take) begin
      rdone_tag_reg   <= verdict_tag;
      rdone_pass_reg  <= 1'b0;
      rdone_flips_reg <= verdict_flips;
      rdone_fmt_reg   <= verdict_fmt;
    end
  end

  assign m_rdone_valid = rdone_valid_reg && rst_n;
  assign m_rdone_tag   = rdone_tag_reg;
  assign m_rdone_pass  = rdone_pass_reg;
  assign m_rdone_flips = rdone_flips_reg;
  assign m_rdone_fmt   = rdone_fmt_reg;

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
      hd_free_valid_reg <= (data_retire && !retire_bypass && !retire_bf)
          || (member_take && !member_done_bypass) || fail_take;
    end
  end

  always @(posedge clk) begin
    if (data_retire) begin
      hd_free_core_reg <= retire_decoder[STORE_W+:`PLS_CORE_W];
      hd_free_half_reg <= retire_decoder[0];
    end else if (member_take) begin
      hd_free_core_reg <= member_done_core;
      hd_free_half_reg <= member_done_half;
    end else if (fail_take) begin
      hd_free_core_reg <= verdict_decoder[STORE_W+:`PLS_CORE_W];
      hd_free_half_reg <= verdict_decoder[0];
    end
  end

  assign hd_free_valid = hd_free_valid_reg && rst_n;
  assign hd_free_core  = hd_free_core_reg;
  assign hd_free_half  = hd_free_half_reg;

  // BF VERDICT
  // A pass is reported when the output engine takes it, a failure when it is dropped.
  wire                  bver_take = (pass_take && verdict_bf) || bf_fail_take;
  reg                   bver_valid_reg;
  reg  [`PLS_TAG_W-1:0] bver_tag_reg;
  reg                   bver_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bver_valid_reg <= 1'b0;
    end else begin
      bver_valid_reg <= bver_take;
    end
  end

  always @(posedge clk) begin
    if (bver_take) begin
      bver_tag_reg  <= verdict_tag;
      bver_pass_reg <= verdict_pass;
    end
  end

  assign m_bver_valid = bver_valid_reg && rst_n;
  assign m_bver_tag   = bver_tag_reg;
  assign m_bver_pass  = bver_pass_reg;

  // BF BUFFER RELEASE
  reg                        bf_free_valid_reg;
  reg [`PLS_BF_ENGINE_W-1:0] bf_free_engine_reg;
  reg [   `PLS_BF_BUF_W-1:0] bf_free_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bf_free_valid_reg <= 1'b0;
    end else begin
      bf_free_valid_reg <= (data_retire && retire_bf) || bf_fail_take;
    end
  end

  always @(posedge clk) begin
    if (data_retire && retire_bf) begin
      bf_free_engine_reg <= retire_decoder[STORE_W+:`PLS_BF_ENGINE_W];
      bf_free_buffer_reg <= retire_decoder[0+:STORE_W];
    end else if (bf_fail_take) begin
      bf_free_engine_reg <= verdict_decoder[STORE_W+:`PLS_BF_ENGINE_W];
      bf_free_buffer_reg <= verdict_decoder[0+:STORE_W];
    end
  end

  assign bf_free_valid  = bf_free_valid_reg && rst_n;
  assign bf_free_engine = bf_free_engine_reg;
  assign bf_free_buffer = bf_free_buffer_reg;

endmodule
