// Phase-1 lane datapath with channel mapping, alignment, old-message removal and min tracking.

`include "pls_defs.vh"

module pls_core_phase1 #(
    parameter integer Z = 256
) (
    input  wire                             clk,
    input  wire [`PLS_LLR_TABLE_W*Z/16-1:0] llr_table,   // one copy per 16 lanes
    input  wire [    `PLS_DEC_OFFSET_W-1:0] offset,
    // column values at stage 2
    input  wire [         `PLS_APP_W*Z-1:0] app_a,
    input  wire [         `PLS_APP_W*Z-1:0] app_b,
    input  wire [         `PLS_BIN_W*Z-1:0] bins_a,
    input  wire [         `PLS_BIN_W*Z-1:0] bins_b,
    input  wire [                 Z/16-1:0] s2_chan_a,   // one copy per 16 lanes
    input  wire [                 Z/16-1:0] s2_chan_b,
    input  wire [                      7:0] s2_shift_a,
    input  wire [                      7:0] s2_shift_b,
    // old check state at stage 3
    input  wire [                 16*Z-1:0] state,       // index, min2 and min1 per lane
    input  wire [                      4:0] s3_pair,
    input  wire                             s3_use_old,
    // old check message signs at stage 4
    input  wire [                    Z-1:0] sign_a,
    input  wire [                    Z-1:0] sign_b,
    // variable-to-check messages at stage 5
    input  wire                             s5_valid_a,
    input  wire                             s5_valid_b,
    output wire [         `PLS_APP_W*Z-1:0] q_a,
    output wire [         `PLS_APP_W*Z-1:0] q_b,
    output wire [                    Z-1:0] hd_a,
    output wire [                    Z-1:0] hd_b,
    // running minimum at stage 6
    input  wire                             s6_valid,
    input  wire [                 Z/16-1:0] s6_first,    // one copy per 16 lanes
    input  wire                             s6_last,
    input  wire [                      4:0] s6_pair,
    // finished layer with the offset applied
    output reg  [         `PLS_MAG_W*Z-1:0] d_min1,
    output reg  [         `PLS_MAG_W*Z-1:0] d_min2,
    output reg  [                  6*Z-1:0] d_index,
    output reg  [                    Z-1:0] d_sign,
    output reg  [                    Z-1:0] d_parity
);

  localparam integer AW = `PLS_APP_W;
  localparam integer MW = `PLS_MAG_W;
  localparam [MW-1:0] MAG_MAX = {MW{1'b1}};
  localparam integer IW = 6;  // edge position in a layer
  localparam integer SW = 16;  // check state per lane
  localparam integer F_MIN1 = 0;
  localparam integer F_MIN2 = 5;
  localparam integer F_INDEX = 10;

  // SATURATING ARITHMETIC
  function automatic [AW-1:0] sat7;
    input [AW:0] value;
    begin
      if (!value[AW] && value[AW-1]) begin
        sat7 = {1'b0, {(AW - 1) {1'b1}}};
      end else if (value[AW] && (!value[AW-1] || value[AW-2:0] == {(AW - 1) {1'b0}})) begin
        sat7 = {1'b1, {(AW - 2) {1'b0}}, 1'b1};
      end else begin
        sat7 = value[AW-1:0];
      end
    end
  endfunction

  function automatic [MW-1:0] magnitude;
    input [AW-1:0] value;
    reg [AW-1:0] absolute;
    begin
      absolute  = value[AW-1] ? ({AW{1'b0}} - value) : value;
      magnitude = (absolute[AW-1:MW] != {(AW - MW) {1'b0}}) ? MAG_MAX : absolute[MW-1:0];
    end
  endfunction

  function automatic [MW-1:0] less_offset;
    input [MW-1:0] value;
    input [`PLS_DEC_OFFSET_W-1:0] amount;
    begin
      less_offset = (value > {{(MW - `PLS_DEC_OFFSET_W) {1'b0}}, amount})
          ? value - {{(MW - `PLS_DEC_OFFSET_W) {1'b0}}, amount} : {MW{1'b0}};
    end
  endfunction

  function automatic [AW-1:0] remove_old;
    input [AW-1:0] app;
    input sign;
    input [MW-1:0] mag;
    reg [AW:0] message;
    begin
      message = sign ? ({(AW + 1) {1'b0}} - {{(AW + 1 - MW) {1'b0}}, mag}) : {{(AW + 1 - MW) {1'b0}}, mag};
      remove_old = sat7({app[AW-1], app} - message);
    end
  endfunction

  function automatic [MW-1:0] old_magnitude;
    input [SW-1:0] lane_state;
    input [IW-1:0] position;
    input use_old;
    begin
      if (!use_old) begin
        old_magnitude = {MW{1'b0}};
      end else if (lane_state[F_INDEX+:IW] == position) begin
        old_magnitude = lane_state[F_MIN2+:MW];
      end else begin
        old_magnitude = lane_state[F_MIN1+:MW];
      end
    end
  endfunction

  // STAGE 2 SELECT
  reg [AW*Z-1:0] select_a;
  reg [AW*Z-1:0] select_b;
  reg [`PLS_LLR_W-1:0] llr_a;
  reg [`PLS_LLR_W-1:0] llr_b;

  integer lane;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      llr_a = llr_table[(lane/16)*`PLS_LLR_TABLE_W+bins_a[lane*`PLS_BIN_W+:`PLS_BIN_W]*`PLS_LLR_W+:`PLS_LLR_W];
      llr_b = llr_table[(lane/16)*`PLS_LLR_TABLE_W+bins_b[lane*`PLS_BIN_W+:`PLS_BIN_W]*`PLS_LLR_W+:`PLS_LLR_W];
      select_a[lane*AW+:AW] = s2_chan_a[lane/16] ? {{(AW - `PLS_LLR_W) {llr_a[`PLS_LLR_W-1]}}, llr_a} : app_a[lane*AW+:AW];
      select_b[lane*AW+:AW] = s2_chan_b[lane/16] ? {{(AW - `PLS_LLR_W) {llr_b[`PLS_LLR_W-1]}}, llr_b} : app_b[lane*AW+:AW];
    end
  end

  // STAGES 2 AND 3 ALIGN
  wire [AW*Z-1:0] aligned_a;
  wire [AW*Z-1:0] aligned_b;

  pls_core_rotator #(
      .Z(Z),
      .WIDTH(AW),
      .RESTORE(0)
  ) u_align_a (
      .clk(clk),
      .in_data(select_a),
      .in_shift(s2_shift_a),
      .out_data(aligned_a)
  );

  pls_core_rotator #(
      .Z(Z),
      .WIDTH(AW),
      .RESTORE(0)
  ) u_align_b (
      .clk(clk),
      .in_data(select_b),
      .in_shift(s2_shift_b),
      .out_data(aligned_b)
  );

  // STAGE 3 OLD MAGNITUDE
  // The first iteration removes a magnitude of zero, which gives the same q as removing no
  // message whatever the stored sign.
  reg [MW*Z-1:0] old_mag_a_reg;
  reg [MW*Z-1:0] old_mag_b_reg;

  always @(posedge clk) begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      old_mag_a_reg[lane*MW+:MW] <= old_magnitude(state[lane*SW+:SW], {s3_pair, 1'b0}, s3_use_old);
      old_mag_b_reg[lane*MW+:MW] <= old_magnitude(state[lane*SW+:SW], {s3_pair, 1'b1}, s3_use_old);
    end
  end

  // STAGE 4 OLD MESSAGE REMOVAL
  reg [AW*Z-1:0] q_a_reg;
  reg [AW*Z-1:0] q_b_reg;
  reg [   Z-1:0] hd_a_reg;
  reg [   Z-1:0] hd_b_reg;

  reg [AW*Z-1:0] q_a_next;
  reg [AW*Z-1:0] q_b_next;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      q_a_next[lane*AW+:AW] =
          remove_old(aligned_a[lane*AW+:AW], sign_a[lane], old_mag_a_reg[lane*MW+:MW]);
      q_b_next[lane*AW+:AW] =
          remove_old(aligned_b[lane*AW+:AW], sign_b[lane], old_mag_b_reg[lane*MW+:MW]);
    end
  end

  always @(posedge clk) begin
    q_a_reg <= q_a_next;
    q_b_reg <= q_b_next;
    for (lane = 0; lane < Z; lane = lane + 1) begin
      hd_a_reg[lane] <= aligned_a[lane*AW+AW-1];
      hd_b_reg[lane] <= aligned_b[lane*AW+AW-1];
    end
  end

  assign q_a  = q_a_reg;
  assign q_b  = q_b_reg;
  assign hd_a = hd_a_reg;
  assign hd_b = hd_b_reg;

  // STAGE 5 PAIR ORDER
  reg [MW*Z-1:0] small_reg;
  reg [MW*Z-1:0] large_reg;
  reg [   Z-1:0] small_side_reg;  // 1 when side B holds the smaller magnitude
  reg [   Z-1:0] pair_sign_reg;
  reg [   Z-1:0] pair_parity_reg;

  reg [MW*Z-1:0] small_next;
  reg [MW*Z-1:0] large_next;
  reg [   Z-1:0] small_side_next;
  reg [   Z-1:0] pair_sign_next;
  reg [   Z-1:0] pair_parity_next;
  reg [MW-1:0] mag_a;
  reg [MW-1:0] mag_b;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      mag_a = s5_valid_a ? magnitude(q_a_reg[lane*AW+:AW]) : MAG_MAX;
      mag_b = s5_valid_b ? magnitude(q_b_reg[lane*AW+:AW]) : MAG_MAX;
      small_next[lane*MW+:MW] = (mag_b < mag_a) ? mag_b : mag_a;
      large_next[lane*MW+:MW] = (mag_b < mag_a) ? mag_a : mag_b;
      small_side_next[lane] = mag_b < mag_a;
      pair_sign_next[lane] = (s5_valid_a && q_a_reg[lane*AW+AW-1]) ^ (s5_valid_b && q_b_reg[lane*AW+AW-1]);
      pair_parity_next[lane] = (s5_valid_a && hd_a_reg[lane]) ^ (s5_valid_b && hd_b_reg[lane]);
    end
  end

  always @(posedge clk) begin
    small_reg       <= small_next;
    large_reg       <= large_next;
    small_side_reg  <= small_side_next;
    pair_sign_reg   <= pair_sign_next;
    pair_parity_reg <= pair_parity_next;
  end

  // STAGE 6 RUNNING MINIMUM
  reg [MW*Z-1:0] run_min1_reg;
  reg [MW*Z-1:0] run_min2_reg;
  reg [IW*Z-1:0] run_index_reg;
  reg [   Z-1:0] run_sign_reg;
  reg [   Z-1:0] run_parity_reg;

  reg [MW*Z-1:0] merge_min1;
  reg [MW*Z-1:0] merge_min2;
  reg [IW*Z-1:0] merge_index;
  reg [   Z-1:0] merge_sign;
  reg [   Z-1:0] merge_parity;
  reg [MW*Z-1:0] offset_min1;
  reg [MW*Z-1:0] offset_min2;
  reg [MW-1:0] base_min1;
  reg [MW-1:0] base_min2;
  reg [IW-1:0] base_index;
  reg [MW-1:0] pair_small;
  reg [MW-1:0] pair_large;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      base_min1  = s6_first[lane/16] ? MAG_MAX : run_min1_reg[lane*MW+:MW];
      base_min2  = s6_first[lane/16] ? MAG_MAX : run_min2_reg[lane*MW+:MW];
      base_index = s6_first[lane/16] ? {IW{1'b0}} : run_index_reg[lane*IW+:IW];
      pair_small = small_reg[lane*MW+:MW];
      pair_large = large_reg[lane*MW+:MW];

      if (pair_small < base_min1) begin
        merge_min1[lane*MW+:MW]  = pair_small;
        merge_min2[lane*MW+:MW]  = (pair_large < base_min1) ? pair_large : base_min1;
        merge_index[lane*IW+:IW] = {s6_pair, small_side_reg[lane]};
      end else begin
        merge_min1[lane*MW+:MW]  = base_min1;
        merge_min2[lane*MW+:MW]  = (pair_small < base_min2) ? pair_small : base_min2;
        merge_index[lane*IW+:IW] = base_index;
      end
      merge_sign[lane] = (!s6_first[lane/16] && run_sign_reg[lane]) ^ pair_sign_reg[lane];
      merge_parity[lane] = (!s6_first[lane/16] && run_parity_reg[lane]) ^ pair_parity_reg[lane];
      offset_min1[lane*MW+:MW] = less_offset(merge_min1[lane*MW+:MW], offset);
      offset_min2[lane*MW+:MW] = less_offset(merge_min2[lane*MW+:MW], offset);
    end
  end

  always @(posedge clk) begin
    if (s6_valid) begin
      run_min1_reg   <= merge_min1;
      run_min2_reg   <= merge_min2;
      run_index_reg  <= merge_index;
      run_sign_reg   <= merge_sign;
      run_parity_reg <= merge_parity;
    end

    if (s6_valid && s6_last) begin
      d_min1   <= offset_min1;
      d_min2   <= offset_min2;
      d_index  <= merge_index;
      d_sign   <= merge_sign;
      d_parity <= merge_parity;
    end
  end

endmodule
