// Bit-flipping channel copy and three result buffers with their release read ports.

`include "pls_defs.vh"

module pls_bf_store #(
    parameter integer Z = 256
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`PLS_BF_BUF_W-1:0] active_buffer,
    // ENGINE READS, data in the next cycle
    input  wire [              3:0] eng_rd_en,
    input  wire [              5:0] eng_rd_addr,
    output wire [          4*Z-1:0] eng_decision,
    output wire [          4*Z-1:0] eng_channel,
    // ENGINE WRITES of S5, made in the next cycle
    input  wire [              3:0] decision_wr_en,
    input  wire [              3:0] channel_wr_en,
    input  wire [              5:0] wr_addr,
    input  wire [          4*Z-1:0] wr_data,
    // RELEASE READS, data `PLS_HD_RD_LAT cycles later
    input  wire                     chk_rd_en,
    input  wire [`PLS_BF_BUF_W-1:0] chk_rd_buffer,
    input  wire [   `PLS_COL_W-1:0] chk_rd_col,
    output wire [            Z-1:0] chk_rd_data,
    input  wire                     out_rd_en,
    input  wire [`PLS_BF_BUF_W-1:0] out_rd_buffer,
    input  wire [   `PLS_COL_W-1:0] out_rd_col,
    output wire [            Z-1:0] out_rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // the table serves every unit, not every entry is used here
  `include "pls_code_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 4;  // A0, A1, B0, B1
  localparam integer BUFFERS = `PLS_BF_BUFFERS;
  localparam integer AW = 6;  // address inside a bank, slot address divided by two
  localparam integer EVEN_DEPTH = (`PLS_BANK_COLS + 1) / 2;
  localparam integer ODD_DEPTH = `PLS_BANK_COLS / 2;
  localparam integer GROUPS = Z / 64;  // control copies, one per 64 lanes

  // REQUEST STAGE
  wire [`PLS_BANK_ADDR_W-1:0] chk_slot_addr = pls_col_addr(chk_rd_col);
  wire [`PLS_BANK_ADDR_W-1:0] out_slot_addr = pls_col_addr(out_rd_col);

  reg                         chk_en_reg;
  reg  [   `PLS_BF_BUF_W-1:0] chk_buffer_reg;
  reg  [                 1:0] chk_bank_reg;
  reg  [              AW-1:0] chk_addr_reg;
  reg                         out_en_reg;
  reg  [   `PLS_BF_BUF_W-1:0] out_buffer_reg;
  reg  [                 1:0] out_bank_reg;
  reg  [              AW-1:0] out_addr_reg;

  // DATA STAGE SELECTS
  reg  [   `PLS_BF_BUF_W+1:0] chk_select_reg;
  reg  [   `PLS_BF_BUF_W+1:0] out_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_en_reg <= 1'b0;
      out_en_reg <= 1'b0;
    end else begin
      chk_en_reg <= chk_rd_en;
      out_en_reg <= out_rd_en;
    end
  end

  always @(posedge clk) begin
    chk_buffer_reg <= chk_rd_buffer;
    chk_bank_reg   <= {pls_col_bank(chk_rd_col), chk_slot_addr[0]};
    chk_addr_reg   <= chk_slot_addr[AW:1];
    out_buffer_reg <= out_rd_buffer;
    out_bank_reg   <= {pls_col_bank(out_rd_col), out_slot_addr[0]};
    out_addr_reg   <= out_slot_addr[AW:1];
    chk_select_reg <= {chk_buffer_reg, chk_bank_reg};
    out_select_reg <= {out_buffer_reg, out_bank_reg};
  end

  // COMMIT STAGE
  // The writes of S5 are registered once more, so that the stop folds into a registered enable
  // and every bank and group of 64 lanes has its own enable and address registers. The block is
  // kept so that synthesis does not join the equal copies back into one wide fan-out.
  reg     [BUFFERS*SLOTS*GROUPS-1:0] decision_wr_reg;
  reg     [        SLOTS*GROUPS-1:0] channel_wr_reg;
  reg     [     SLOTS*GROUPS*AW-1:0] wr_addr_reg;
  reg     [                 4*Z-1:0] wr_data_reg;

  integer                            write_buffer;
  integer                            write_bank;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      decision_wr_reg <= {BUFFERS * SLOTS * GROUPS{1'b0}};
      channel_wr_reg  <= {SLOTS * GROUPS{1'b0}};
    end else begin
      for (write_buffer = 0; write_buffer < BUFFERS; write_buffer = write_buffer + 1) begin
        for (write_bank = 0; write_bank < SLOTS; write_bank = write_bank + 1) begin
          decision_wr_reg[(write_buffer*SLOTS+write_bank)*GROUPS+:GROUPS] <= {GROUPS{
              decision_wr_en[write_bank] && active_buffer == write_buffer[`PLS_BF_BUF_W-1:0]}};
        end
      end
      for (write_bank = 0; write_bank < SLOTS; write_bank = write_bank + 1) begin
        channel_wr_reg[write_bank*GROUPS+:GROUPS] <= {GROUPS{channel_wr_en[write_bank]}};
      end
    end

    wr_addr_reg <= {SLOTS * GROUPS{wr_addr}};
    wr_data_reg <= wr_data;
  end

  // RESULT BUFFERS
  // Buffer b, bank j is array 4b + j. The engine reads only the active buffer and the release
  // ports only held ones, so a release read never meets an engine read.
  wire [Z-1:0] decision_data[0:4*SLOTS-1];
  wire [Z-1:0] channel_data [  0:SLOTS-1];

  genvar buffer;
  genvar bank;

  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      localparam [`PLS_BF_BUF_W-1:0] BUFFER = buffer;

      for (bank = 0; bank < SLOTS; bank = bank + 1) begin : g_bank
        localparam [1:0] BANK = bank;

        wire eng_hit = eng_rd_en[bank] && active_buffer == BUFFER;
        wire chk_hit = chk_en_reg && chk_buffer_reg == BUFFER && chk_bank_reg == BANK;
        wire out_hit = out_en_reg && out_buffer_reg == BUFFER && out_bank_reg == BANK;
        wire [AW-1:0] rd_addr = eng_hit ? eng_rd_addr : chk_hit ? chk_addr_reg : out_addr_reg;

        pls_ram_1r1w #(
            .WIDTH (Z),
            .DEPTH ((bank % 2 == 0) ? EVEN_DEPTH : ODD_DEPTH),
            .ADDR_W(AW),
            .GROUPS(GROUPS)
        ) u_ram (
            .clk(clk),
            .wr_en({GROUPS{rst_n}} & decision_wr_reg[(buffer*SLOTS+bank)*GROUPS+:GROUPS]),
            .wr_addr(wr_addr_reg[bank*GROUPS*AW+:GROUPS*AW]),
            .wr_data(wr_data_reg[bank*Z+:Z]),
            .rd_en({GROUPS{eng_hit || chk_hit || out_hit}}),
            .rd_addr({GROUPS{rd_addr}}),
            .rd_data(decision_data[buffer*SLOTS+bank])
        );
      end
    end

    // Buffer 3 does not exist and reads zero.
    for (bank = BUFFERS * SLOTS; bank < 4 * SLOTS; bank = bank + 1) begin : g_none
      assign decision_data[bank] = {Z{1'b0}};
    end

    // CHANNEL COPY
    for (bank = 0; bank < SLOTS; bank = bank + 1) begin : g_channel
      pls_ram_1r1w #(
          .WIDTH (Z),
          .DEPTH ((bank % 2 == 0) ? EVEN_DEPTH : ODD_DEPTH),
          .ADDR_W(AW),
          .GROUPS(GROUPS)
      ) u_ram (
          .clk(clk),
          .wr_en({GROUPS{rst_n}} & channel_wr_reg[bank*GROUPS+:GROUPS]),
          .wr_addr(wr_addr_reg[bank*GROUPS*AW+:GROUPS*AW]),
          .wr_data(wr_data_reg[bank*Z+:Z]),
          .rd_en({GROUPS{eng_rd_en[bank]}}),
          .rd_addr({GROUPS{eng_rd_addr}}),
          .rd_data(channel_data[bank])
      );

      assign eng_decision[bank*Z+:Z] = decision_data[active_buffer*SLOTS+bank];
      assign eng_channel[bank*Z+:Z]  = channel_data[bank];
    end
  endgenerate

  assign chk_rd_data = decision_data[chk_select_reg];
  assign out_rd_data = decision_data[out_select_reg];

endmodule
