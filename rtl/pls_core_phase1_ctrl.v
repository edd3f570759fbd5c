// Phase-1 control pipeline from the issued pair to the finished layer.

module pls_core_phase1_ctrl #(
    parameter integer Z = 256
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            kill,
    // issued pair at stage 1
    input  wire            s1_valid,
    input  wire            s1_iter1,
    input  wire            s1_first,
    input  wire            s1_last,
    input  wire [     3:0] s1_layer,
    input  wire [     4:0] s1_pair,
    input  wire [     8:0] s1_index,
    input  wire            s1_valid_a,
    input  wire            s1_valid_b,
    input  wire            s1_init_a,
    input  wire            s1_init_b,
    input  wire [     7:0] s1_shift_a,
    input  wire [     7:0] s1_shift_b,
    // channel select and alignment at stage 2
    output wire [Z/16-1:0] s2_chan_a,        // one copy per 16 lanes
    output wire [Z/16-1:0] s2_chan_b,
    output wire [     7:0] s2_shift_a,
    output wire [     7:0] s2_shift_b,
    // edge sign read and old check state at stage 3
    output wire            s3_sign_rd_en_a,
    output wire            s3_sign_rd_en_b,
    output wire [     8:0] s3_index,
    output wire [     4:0] s3_pair,
    output wire            s3_iter1,
    // variable-to-check messages at stages 4 and 5
    output wire            s4_valid,
    output wire            s5_valid,
    output wire            s5_valid_a,
    output wire            s5_valid_b,
    // running minimum at stage 6
    output wire            s6_valid,
    output wire [Z/16-1:0] s6_first,         // one copy per 16 lanes
    output wire            s6_last,
    output wire [     4:0] s6_pair,
    output wire [     3:0] s6_layer,
    output wire            d_load            // the last pair of a layer leaves stage 6
);

  localparam integer LANE_COPIES = Z / 16;  // lane select copies, one per 16 lanes

  // STAGE REGISTERS
  reg [            7:0] s2_shift_a_reg;
  reg [            7:0] s2_shift_b_reg;
  reg                   s2_valid_reg;
  reg                   s2_iter1_reg;
  reg                   s2_first_reg;
  reg                   s2_last_reg;
  reg [            3:0] s2_layer_reg;
  reg [            4:0] s2_pair_reg;
  reg [            8:0] s2_index_reg;
  reg                   s2_valid_a_reg;
  reg                   s2_valid_b_reg;

  reg                   s3_valid_reg;
  reg                   s3_iter1_reg;
  reg                   s3_first_reg;
  reg                   s3_last_reg;
  reg [            3:0] s3_layer_reg;
  reg [            4:0] s3_pair_reg;
  reg [            8:0] s3_index_reg;
  reg                   s3_valid_a_reg;
  reg                   s3_valid_b_reg;

  reg                   s4_valid_reg;
  reg                   s4_first_reg;
  reg                   s4_last_reg;
  reg [            3:0] s4_layer_reg;
  reg [            4:0] s4_pair_reg;
  reg                   s4_valid_a_reg;
  reg                   s4_valid_b_reg;

  reg                   s5_valid_reg;
  reg                   s5_first_reg;
  reg                   s5_last_reg;
  reg [            3:0] s5_layer_reg;
  reg [            4:0] s5_pair_reg;
  reg                   s5_valid_a_reg;
  reg                   s5_valid_b_reg;

  reg                   s6_valid_reg;
  reg                   s6_last_reg;
  reg [            3:0] s6_layer_reg;
  reg [            4:0] s6_pair_reg;

  // The channel selects and the first-pair flag of the running minimum have one register per 16
  // lanes, kept apart in synthesis, so that no single register drives a whole column.
  reg [LANE_COPIES-1:0] s2_chan_a_reg;
  reg [LANE_COPIES-1:0] s2_chan_b_reg;
  reg [LANE_COPIES-1:0] s6_first_reg;

  (* keep *)
  always @(posedge clk) begin
    s2_chan_a_reg <= {LANE_COPIES{s1_iter1 && s1_init_a}};
    s2_chan_b_reg <= {LANE_COPIES{s1_iter1 && s1_init_b}};
    s6_first_reg  <= {LANE_COPIES{s5_first_reg}};
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_shift_a_reg <= s1_shift_a;
    s2_shift_b_reg <= s1_shift_b;
    s2_iter1_reg   <= s1_iter1;
    s2_first_reg   <= s1_first;
    s2_last_reg    <= s1_last;
    s2_layer_reg   <= s1_layer;
    s2_pair_reg    <= s1_pair;
    s2_index_reg   <= s1_index;
    s2_valid_a_reg <= s1_valid_a;
    s2_valid_b_reg <= s1_valid_b;

    s3_iter1_reg   <= s2_iter1_reg;
    s3_first_reg   <= s2_first_reg;
    s3_last_reg    <= s2_last_reg;
    s3_layer_reg   <= s2_layer_reg;
    s3_pair_reg    <= s2_pair_reg;
    s3_index_reg   <= s2_index_reg;
    s3_valid_a_reg <= s2_valid_a_reg;
    s3_valid_b_reg <= s2_valid_b_reg;

    s4_first_reg   <= s3_first_reg;
    s4_last_reg    <= s3_last_reg;
    s4_layer_reg   <= s3_layer_reg;
    s4_pair_reg    <= s3_pair_reg;
    s4_valid_a_reg <= s3_valid_a_reg;
    s4_valid_b_reg <= s3_valid_b_reg;

    s5_first_reg   <= s4_first_reg;
    s5_last_reg    <= s4_last_reg;
    s5_layer_reg   <= s4_layer_reg;
    s5_pair_reg    <= s4_pair_reg;
    s5_valid_a_reg <= s4_valid_a_reg;
    s5_valid_b_reg <= s4_valid_b_reg;

    s6_last_reg    <= s5_last_reg;
    s6_layer_reg   <= s5_layer_reg;
    s6_pair_reg    <= s5_pair_reg;
  end

  // STAGE OUTPUTS
  // The old edge signs are read from the second iteration on.
  assign s2_chan_a       = s2_chan_a_reg;
  assign s2_chan_b       = s2_chan_b_reg;
  assign s2_shift_a      = s2_shift_a_reg;
  assign s2_shift_b      = s2_shift_b_reg;
  assign s3_sign_rd_en_a = s3_valid_reg && s3_valid_a_reg && !s3_iter1_reg;
  assign s3_sign_rd_en_b = s3_valid_reg && s3_valid_b_reg && !s3_iter1_reg;
  assign s3_index        = s3_index_reg;
  assign s3_pair         = s3_pair_reg;
  assign s3_iter1        = s3_iter1_reg;
  assign s4_valid        = s4_valid_reg;
  assign s5_valid        = s5_valid_reg;
  assign s5_valid_a      = s5_valid_a_reg;
  assign s5_valid_b      = s5_valid_b_reg;
  assign s6_valid        = s6_valid_reg;
  assign s6_first        = s6_first_reg;
  assign s6_last         = s6_last_reg;
  assign s6_pair         = s6_pair_reg;
  assign s6_layer        = s6_layer_reg;
  assign d_load          = s6_valid_reg && s6_last_reg;

endmodule
