// Phase-2 lane datapath with the new check message, APP update, flip test and restoring rotation.

`include "pls_defs.vh"

module pls_core_phase2 #(
    parameter integer Z = 256
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // layer state, taken with the first pair of the layer
    input  wire                    load,
    input  wire [`PLS_MAG_W*Z-1:0] d_min1,
    input  wire [`PLS_MAG_W*Z-1:0] d_min2,
    input  wire [         6*Z-1:0] d_index,
    input  wire [           Z-1:0] d_sign,
    input  wire [           Z-1:0] d_parity,
    output wire                    parity_zero,
    output wire                    weight_valid,
    output wire [             8:0] weight_count,
    // check message choice in the issue cycle of a pair
    input  wire                    issue_first,
    input  wire [             4:0] issue_pair,
    // stored variable-to-check messages at stage A
    input  wire [`PLS_APP_W*Z-1:0] q_a,
    input  wire [`PLS_APP_W*Z-1:0] q_b,
    input  wire [           Z-1:0] hd_a,
    input  wire [           Z-1:0] hd_b,
    input  wire                    a_valid_a,
    input  wire                    a_valid_b,
    // edge signs and restoring rotation at stage B
    output wire [           Z-1:0] sign_a,
    output wire [           Z-1:0] sign_b,
    input  wire [             7:0] b_shift_a,
    input  wire [             7:0] b_shift_b,
    // flip of any hard decision of the pair at stage C
    output wire                    flip_any,
    // updated APP in column order at stage D
    output wire [`PLS_APP_W*Z-1:0] app_a,
    output wire [`PLS_APP_W*Z-1:0] app_b
);

  localparam integer AW = `PLS_APP_W;
  localparam integer MW = `PLS_MAG_W;
  localparam integer IW = 6;  // edge position in a layer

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

  function automatic [AW-1:0] add_new;
    input [AW-1:0] q;
    input sign;
    input [MW-1:0] mag;
    reg [AW:0] message;
    begin
      message = sign ? ({(AW + 1) {1'b0}} - {{(AW + 1 - MW) {1'b0}}, mag}) : {{(AW + 1 - MW) {1'b0}}, mag};
      add_new = sat7({q[AW-1], q} + message);
    end
  endfunction

  // LAYER STATE
  reg [MW*Z-1:0] min1_reg;
  reg [MW*Z-1:0] min2_reg;
  reg [IW*Z-1:0] index_reg;
  reg [   Z-1:0] sign_reg;
  reg [   Z-1:0] parity_reg;
  reg            load_reg;

  always @(posedge clk) begin
    if (load) begin
      min1_reg   <= d_min1;
      min2_reg   <= d_min2;
      index_reg  <= d_index;
      sign_reg   <= d_sign;
      parity_reg <= d_parity;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= load;
    end
  end

  assign parity_zero = parity_reg == {Z{1'b0}};

  // LAYER WEIGHT
  // The count takes three cycles, which the monitor's timing of the iteration end relies on.
  reg [2:0] weight_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      weight_valid_reg <= 3'd0;
    end else begin
      weight_valid_reg <= {weight_valid_reg[1:0], load_reg};
    end
  end

  assign weight_valid = weight_valid_reg[2];

  pls_popcount #(
      .WIDTH  (Z),
      .COUNT_W(9),
      .LATENCY(3)
  ) u_weight (
      .clk(clk),
      .in_bits(parity_reg),
      .out_count(weight_count)
  );

  // ISSUE STAGE MESSAGE MAGNITUDE
  // The magnitude of each side is chosen one cycle before its q arrives, so that stage A is only
  // the add. The first pair of a layer takes the finished state directly, because the layer
  // registers load in that same cycle.
  reg [MW*Z-1:0] mag_a_next;
  reg [MW*Z-1:0] mag_b_next;
  reg [MW*Z-1:0] mag_a_reg;
  reg [MW*Z-1:0] mag_b_reg;
  reg [IW-1:0] issue_index;
  reg [MW-1:0] issue_min1;
  reg [MW-1:0] issue_min2;

  integer lane;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      issue_index = issue_first ? d_index[lane*IW+:IW] : index_reg[lane*IW+:IW];
      issue_min1 = issue_first ? d_min1[lane*MW+:MW] : min1_reg[lane*MW+:MW];
      issue_min2 = issue_first ? d_min2[lane*MW+:MW] : min2_reg[lane*MW+:MW];
      mag_a_next[lane*MW+:MW] = (issue_index == {issue_pair, 1'b0}) ? issue_min2 : issue_min1;
      mag_b_next[lane*MW+:MW] = (issue_index == {issue_pair, 1'b1}) ? issue_min2 : issue_min1;
    end
  end

  always @(posedge clk) begin
    mag_a_reg <= mag_a_next;
    mag_b_reg <= mag_b_next;
  end

  // STAGE A NEW MESSAGE AND APP
  reg [AW*Z-1:0] app_a_next;
  reg [AW*Z-1:0] app_b_next;
  reg [   Z-1:0] sign_a_next;
  reg [   Z-1:0] sign_b_next;
  reg [   Z-1:0] flip_next;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      sign_a_next[lane] = sign_reg[lane] ^ q_a[lane*AW+AW-1];
      sign_b_next[lane] = sign_reg[lane] ^ q_b[lane*AW+AW-1];
      app_a_next[lane*AW+:AW] =
          add_new(q_a[lane*AW+:AW], sign_a_next[lane], mag_a_reg[lane*MW+:MW]);
      app_b_next[lane*AW+:AW] =
          add_new(q_b[lane*AW+:AW], sign_b_next[lane], mag_b_reg[lane*MW+:MW]);
      flip_next[lane] = (a_valid_a && (app_a_next[lane*AW+AW-1] != hd_a[lane]))
          || (a_valid_b && (app_b_next[lane*AW+AW-1] != hd_b[lane]));
    end
  end

  reg [AW*Z-1:0] app_a_reg;
  reg [AW*Z-1:0] app_b_reg;
  reg [   Z-1:0] sign_a_reg;
  reg [   Z-1:0] sign_b_reg;
  reg [   Z-1:0] flip_reg;
  reg            flip_any_reg;

  always @(posedge clk) begin
    app_a_reg    <= app_a_next;
    app_b_reg    <= app_b_next;
    sign_a_reg   <= sign_a_next;
    sign_b_reg   <= sign_b_next;
    flip_reg     <= flip_next;
    flip_any_reg <= flip_reg != {Z{1'b0}};
  end

  assign sign_a   = sign_a_reg;
  assign sign_b   = sign_b_reg;
  assign flip_any = flip_any_reg;

  // STAGES B AND C RESTORE
  pls_core_rotator #(
      .Z(Z),
      .WIDTH(AW),
      .RESTORE(1)
  ) u_restore_a (
      .clk(clk),
      .in_data(app_a_reg),
      .in_shift(b_shift_a),
      .out_data(app_a)
  );

  pls_core_rotator #(
      .Z(Z),
      .WIDTH(AW),
      .RESTORE(1)
  ) u_restore_b (
      .clk(clk),
      .in_data(app_b_reg),
      .in_shift(b_shift_b),
      .out_data(app_b)
  );

endmodule
