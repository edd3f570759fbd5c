// Arrays of the min-sum core with the control copies of their tile groups.

`include "pls_defs.vh"

module pls_core_mem #(
    parameter integer Z          = 256,
    parameter integer APP_COPIES = 4     // write-back copies per APP array
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   accept,
    input  wire                                   kill,
    // APP values by column address
    input  wire [                 APP_COPIES-1:0] app_rd_en_a,
    input  wire [                 APP_COPIES-1:0] app_rd_en_b,
    input  wire [APP_COPIES*`PLS_BANK_ADDR_W-1:0] app_rd_addr_a,
    input  wire [APP_COPIES*`PLS_BANK_ADDR_W-1:0] app_rd_addr_b,
    output wire [               `PLS_APP_W*Z-1:0] app_rd_a,
    output wire [               `PLS_APP_W*Z-1:0] app_rd_b,
    // APP write-back, due in the next cycle, and its values
    input  wire                                   app_wr_next_a,
    input  wire                                   app_wr_next_b,
    input  wire [           `PLS_BANK_ADDR_W-1:0] app_wr_next_addr_a,
    input  wire [           `PLS_BANK_ADDR_W-1:0] app_wr_next_addr_b,
    input  wire [               `PLS_APP_W*Z-1:0] app_wr_a,
    input  wire [               `PLS_APP_W*Z-1:0] app_wr_b,
    // edge signs by schedule index
    input  wire                                   sign_rd_en_a,
    input  wire                                   sign_rd_en_b,
    input  wire [                            8:0] sign_rd_index,
    output wire [                          Z-1:0] sign_rd_a,
    output wire [                          Z-1:0] sign_rd_b,
    input  wire                                   sign_wr_en_a,
    input  wire                                   sign_wr_en_b,
    input  wire [                            8:0] sign_wr_index,
    input  wire [                          Z-1:0] sign_wr_a,
    input  wire [                          Z-1:0] sign_wr_b,
    // check state by layer, read in the cycle after state_rd_next
    input  wire                                   state_rd_next,
    input  wire [                            3:0] state_rd_layer_next,
    output wire [                       16*Z-1:0] state_rd,
    input  wire                                   d_load,
    input  wire [                            3:0] d_layer,
    input  wire [               `PLS_MAG_W*Z-1:0] d_min1,
    input  wire [               `PLS_MAG_W*Z-1:0] d_min2,
    input  wire [                        6*Z-1:0] d_index,
    // variable-to-check FIFO, written and read in the cycle after each _next
    input  wire                                   fifo_wr_next,
    input  wire                                   fifo_wr,
    input  wire [         (2*`PLS_APP_W+2)*Z-1:0] fifo_wr_data,
    input  wire                                   fifo_rd_next,
    input  wire                                   fifo_rd,
    output wire [         (2*`PLS_APP_W+2)*Z-1:0] fifo_rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = `PLS_APP_W;
  localparam integer BA = `PLS_BANK_ADDR_W;
  localparam integer FIFO_DEPTH = 32;
  localparam integer FIFO_ADDR_W = 5;
  localparam integer FIFO_W = (2 * AW + 2) * Z;  // q and phase-1 hard decision of both sides
  localparam integer GROUPS = 8;  // control copies of the FIFO and check-state arrays
  localparam integer MW = `PLS_MAG_W;
  localparam integer IW = 6;  // edge position in a layer
  localparam integer STATE_W = (IW + 2 * MW) * Z;  // index, min2 and min1 per lane
  localparam integer SIGN_DEPTH = (PLS_SCHED_LEN_2K > PLS_SCHED_LEN) ? PLS_SCHED_LEN_2K : PLS_SCHED_LEN;

  integer lane;
  integer group;

  // APP MEMORY
  // Array enables are gated by reset so that no access starts from a register that is not reset yet.
  // The write-back enable and address have a kept register per group of APP tiles, apart from
  // the pair that the hard-decision store reads.
  reg [   APP_COPIES-1:0] app_wr_en_a_reg;
  reg [   APP_COPIES-1:0] app_wr_en_b_reg;
  reg [BA*APP_COPIES-1:0] app_wr_addr_a_reg;
  reg [BA*APP_COPIES-1:0] app_wr_addr_b_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      app_wr_en_a_reg <= {APP_COPIES{1'b0}};
      app_wr_en_b_reg <= {APP_COPIES{1'b0}};
    end else begin
      app_wr_en_a_reg <= {APP_COPIES{app_wr_next_a}};
      app_wr_en_b_reg <= {APP_COPIES{app_wr_next_b}};
    end
    app_wr_addr_a_reg <= {APP_COPIES{app_wr_next_addr_a}};
    app_wr_addr_b_reg <= {APP_COPIES{app_wr_next_addr_b}};
  end

  pls_ram_1r1w #(
      .WIDTH (AW * Z),
      .DEPTH (`PLS_BANK_COLS),
      .ADDR_W(BA),
      .GROUPS(APP_COPIES)
  ) u_app_a (
      .clk(clk),
      .wr_en({APP_COPIES{rst_n}} & app_wr_en_a_reg),
      .wr_addr(app_wr_addr_a_reg),
      .wr_data(app_wr_a),
      .rd_en({APP_COPIES{rst_n}} & app_rd_en_a),
      .rd_addr(app_rd_addr_a),
      .rd_data(app_rd_a)
  );

  pls_ram_1r1w #(
      .WIDTH (AW * Z),
      .DEPTH (`PLS_BANK_COLS),
      .ADDR_W(BA),
      .GROUPS(APP_COPIES)
  ) u_app_b (
      .clk(clk),
      .wr_en({APP_COPIES{rst_n}} & app_wr_en_b_reg),
      .wr_addr(app_wr_addr_b_reg),
      .wr_data(app_wr_b),
      .rd_en({APP_COPIES{rst_n}} & app_rd_en_b),
      .rd_addr(app_rd_addr_b),
      .rd_data(app_rd_b)
  );

  // EDGE SIGNS, ADDRESSED BY SCHEDULE INDEX
  pls_ram_1r1w #(
      .WIDTH (Z),
      .DEPTH (SIGN_DEPTH),
      .ADDR_W(9)
  ) u_sign_a (
      .clk(clk),
      .wr_en(rst_n && sign_wr_en_a),
      .wr_addr(sign_wr_index),
      .wr_data(sign_wr_a),
      .rd_en(rst_n && sign_rd_en_a),
      .rd_addr(sign_rd_index),
      .rd_data(sign_rd_a)
  );

  pls_ram_1r1w #(
      .WIDTH (Z),
      .DEPTH (SIGN_DEPTH),
      .ADDR_W(9)
  ) u_sign_b (
      .clk(clk),
      .wr_en(rst_n && sign_wr_en_b),
      .wr_addr(sign_wr_index),
      .wr_data(sign_wr_b),
      .rd_en(rst_n && sign_rd_en_b),
      .rd_addr(sign_rd_index),
      .rd_data(sign_rd_b)
  );

  // CHECK STATE PER LAYER
  // The old state is read with the first pair of a layer at stage 2 and held by the array for
  // the whole layer, so phase 1 picks each old magnitude at stage 3.
  reg [  GROUPS-1:0] d_write_reg;
  reg [GROUPS*4-1:0] d_layer_reg;
  reg [  GROUPS-1:0] state_rd_en_reg;
  reg [GROUPS*4-1:0] state_rd_layer_reg;
  reg [ STATE_W-1:0] state_wr;

  always @* begin
    for (lane = 0; lane < Z; lane = lane + 1) begin
      state_wr[lane*(IW+2*MW)+:IW+2*MW] = {
        d_index[lane*IW+:IW], d_min2[lane*MW+:MW], d_min1[lane*MW+:MW]
      };
    end
  end

  // Every group of check-state tiles has its own enable and address registers. The block is
  // kept so that synthesis does not join the equal copies back into one wide fan-out.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      d_write_reg     <= {GROUPS{1'b0}};
      state_rd_en_reg <= {GROUPS{1'b0}};
    end else begin
      d_write_reg     <= {GROUPS{d_load}};
      state_rd_en_reg <= {GROUPS{state_rd_next}};
    end

    if (d_load) begin
      d_layer_reg <= {GROUPS{d_layer}};
    end
    state_rd_layer_reg <= {GROUPS{state_rd_layer_next}};
  end

  pls_ram_1r1w #(
      .WIDTH (STATE_W),
      .DEPTH (`PLS_LAYERS),
      .ADDR_W(4),
      .GROUPS(GROUPS)
  ) u_state (
      .clk(clk),
      .wr_en({GROUPS{rst_n}} & d_write_reg),
      .wr_addr(d_layer_reg),
      .wr_data(state_wr),
      .rd_en({GROUPS{rst_n}} & state_rd_en_reg),
      .rd_addr(state_rd_layer_reg),
      .rd_data(state_rd)
  );

  // VARIABLE-TO-CHECK FIFO
  reg [            GROUPS-1:0] fifo_wr_en_reg;
  reg [            GROUPS-1:0] fifo_rd_en_reg;
  reg [GROUPS*FIFO_ADDR_W-1:0] fifo_wr_ptr_reg;
  reg [GROUPS*FIFO_ADDR_W-1:0] fifo_rd_ptr_reg;

  pls_ram_1r1w #(
      .WIDTH (FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W),
      .GROUPS(GROUPS)
  ) u_fifo (
      .clk(clk),
      .wr_en({GROUPS{rst_n}} & fifo_wr_en_reg),
      .wr_addr(fifo_wr_ptr_reg),
      .wr_data(fifo_wr_data),
      .rd_en({GROUPS{rst_n}} & fifo_rd_en_reg),
      .rd_addr(fifo_rd_ptr_reg),
      .rd_data(fifo_rd_data)
  );

  // Every group of FIFO tiles has its own enable and pointer registers, kept apart as those of
  // the check state. The read enables load the phase-2 issue of the next cycle.
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_en_reg <= {GROUPS{1'b0}};
      fifo_rd_en_reg <= {GROUPS{1'b0}};
    end else begin
      fifo_wr_en_reg <= {GROUPS{fifo_wr_next && !kill}};
      fifo_rd_en_reg <= {GROUPS{fifo_rd_next}};
    end

    if (!rst_n || accept) begin
      fifo_wr_ptr_reg <= {GROUPS * FIFO_ADDR_W{1'b0}};
      fifo_rd_ptr_reg <= {GROUPS * FIFO_ADDR_W{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (fifo_wr && !kill) begin
          fifo_wr_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] <=
              fifo_wr_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] + 1'b1;
        end
        if (fifo_rd && !kill) begin
          fifo_rd_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] <=
              fifo_rd_ptr_reg[group*FIFO_ADDR_W+:FIFO_ADDR_W] + 1'b1;
        end
      end
    end
  end

endmodule
