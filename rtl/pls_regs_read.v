// AXI4-Lite read channel of the register file with its read mux.

`include "pls_defs.vh"

module pls_regs_read (
    input wire clk,
    input wire rst_n,

    // REGISTER READ PORT
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    // Address bits 1:0 are ignored, as every register is one aligned word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`PLS_AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // REGISTERS
    input wire [32*`PLS_REG_CTRL_WORDS-1:0] ctrl_space,

    // TABLES
    input  wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_tlc_stored,
    input  wire [          `PLS_DIES*`PLS_ENTRY_W-1:0] sticky_qlc_stored,
    input  wire [`PLS_LLR_TABLES*`PLS_LLR_TABLE_W-1:0] llr_tables,
    output wire                                        rt_axi_rd_req,
    output wire [                 `PLS_RT_INDEX_W-1:0] rt_axi_rd_index,
    input  wire                                        rt_axi_rd_grant,
    input  wire [                 `PLS_RT_ENTRY_W-1:0] rt_axi_rd_data,

    // STATISTICS
    output wire                         stats_rd_en,
    output wire [`PLS_STATS_WORD_W-1:0] stats_rd_word,
    input  wire [                 31:0] stats_ctl_value,
    input  wire [                 31:0] stats_rd_data
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer WORD_W = `PLS_AXIL_ADDR_W - 2;
  localparam integer CTRL_WORDS = `PLS_REG_CTRL_WORDS;
  localparam [WORD_W-1:0] CTRL_END = CTRL_WORDS[WORD_W-1:0];
  localparam integer EXT_WORD0_LSB = `PLS_TLC_OFFSETS_W;
  localparam integer EXT_WORD1_LSB = `PLS_TLC_OFFSETS_W + `PLS_RT_WORD_W;

  // A table window is aligned to its size, so the word bits above its offset select it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic in_window;
    input [`PLS_AXIL_ADDR_W-1:0] base;
    input integer offset_w;
    input [WORD_W-1:0] word;
    begin
      in_window = (word >> offset_w) == (base[`PLS_AXIL_ADDR_W-1:2] >> offset_w);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS
  reg               ar_full_reg;
  reg  [WORD_W-1:0] ar_word_reg;
  reg               rt_wait_reg;  // retry table data arrives this cycle
  reg               r_valid_reg;
  reg  [      31:0] r_data_reg;
  reg  [       1:0] r_resp_reg;
  wire [WORD_W-1:0] rd_word;
  wire              rd_retry_ext;
  wire              rd_retry;

  assign s_axil_arready = rst_n && !ar_full_reg && !r_valid_reg;
  assign s_axil_rvalid = rst_n && r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;

  assign rd_word = ar_word_reg;
  // The statistics unit takes its snapshot value on the AR handshake edge.
  assign stats_rd_en = s_axil_arvalid && s_axil_arready;
  assign stats_rd_word = s_axil_araddr[2+:`PLS_STATS_WORD_W];
  assign rd_retry_ext = in_window(`PLS_REG_RETRY_EXT_BASE, `PLS_REG_RETRY_WORD_W, rd_word);
  assign rd_retry = in_window(`PLS_REG_RETRY_BASE, `PLS_REG_RETRY_WORD_W, rd_word) || rd_retry_ext;
  assign rt_axi_rd_req = ar_full_reg && rd_retry && !rt_wait_reg;
  assign rt_axi_rd_index = rd_word[`PLS_REG_RETRY_WORD_W-1:1];

  // READ MUX
  reg  [                   31:0] rd_value;
  reg                            rd_mapped;
  wire [`PLS_REG_LLR_WORD_W-1:0] rd_llr_index;
  wire [         `PLS_DIE_W-1:0] rd_die;
  wire [   `PLS_AXIL_ADDR_W-1:0] rd_byte_addr;

  assign rd_llr_index = rd_word[`PLS_REG_LLR_WORD_W-1:0];
  assign rd_die = rd_word[`PLS_DIE_W-1:0];
  assign rd_byte_addr = {rd_word, 2'b00};

  // Control register of the held address
  reg     [31:0] ctrl_value;
  integer        ctrl_word;

  always @(*) begin
    ctrl_value = 32'd0;
    for (ctrl_word = 0; ctrl_word < CTRL_WORDS; ctrl_word = ctrl_word + 1) begin
      if (rd_word == ctrl_word[WORD_W-1:0]) begin
        ctrl_value = ctrl_space[ctrl_word*32+:32];
      end
    end
  end

  always @(*) begin
    rd_value  = 32'd0;
    rd_mapped = 1'b1;
    if (in_window(`PLS_REG_STATS_BASE, `PLS_STATS_WORD_W, rd_word)) begin
      rd_value = (rd_byte_addr == `PLS_REG_STATS_CONTROL) ? stats_ctl_value : stats_rd_data;
    end else if (in_window(`PLS_REG_STICKY_BASE, `PLS_REG_STICKY_WORD_W, rd_word)) begin
      rd_value = {
        {(32 - `PLS_ENTRY_W) {1'b0}}, sticky_tlc_stored[rd_die*`PLS_ENTRY_W+:`PLS_ENTRY_W]
      };
    end else if (in_window(`PLS_REG_STICKY_QLC_BASE, `PLS_REG_STICKY_WORD_W, rd_word)) begin
      rd_value = {
        {(32 - `PLS_ENTRY_W) {1'b0}}, sticky_qlc_stored[rd_die*`PLS_ENTRY_W+:`PLS_ENTRY_W]
      };
    end else if (in_window(`PLS_REG_LLR_BASE, `PLS_REG_LLR_WORD_W, rd_word)) begin
      rd_value = {{(32 - `PLS_LLR_W) {1'b0}}, llr_tables[rd_llr_index*`PLS_LLR_W+:`PLS_LLR_W]};
    end else if (rd_word < CTRL_END) begin
      rd_value = ctrl_value;
    end else begin
      rd_mapped = 1'b0;
    end
  end

  // RETRY TABLE WORDS
  wire [31:0] rt_word1_value;
  reg  [31:0] rt_word_value;

  assign rt_word1_value = {
    {(`PLS_RT_WORD_W - `PLS_RT_WORD1_W) {1'b0}},
    rt_axi_rd_data[`PLS_RT_CLASS_LSB+:`PLS_CLASS_W],
    rt_axi_rd_data[`PLS_RT_WORD_W+:`PLS_RT_WORD1_LEVELS_W]
  };

  always @(*) begin
    case ({
      rd_retry_ext, rd_word[0]
    })
      2'b00:   rt_word_value = rt_axi_rd_data[0+:`PLS_RT_WORD_W];
      2'b01:   rt_word_value = rt_word1_value;
      2'b10:   rt_word_value = rt_axi_rd_data[EXT_WORD0_LSB+:`PLS_RT_WORD_W];
      default: rt_word_value = rt_axi_rd_data[EXT_WORD1_LSB+:`PLS_RT_WORD_W];
    endcase
  end

  // CHANNEL STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      rt_wait_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_reg <= 1'b1;
      end else if (ar_full_reg && !rd_retry) begin
        ar_full_reg <= 1'b0;
        r_valid_reg <= 1'b1;
      end else if (rt_wait_reg) begin
        ar_full_reg <= 1'b0;
        r_valid_reg <= 1'b1;
      end
      rt_wait_reg <= rt_axi_rd_grant;
      if (r_valid_reg && s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_word_reg <= s_axil_araddr[`PLS_AXIL_ADDR_W-1:2];
    end
    if (ar_full_reg && !rd_retry) begin
      r_resp_reg <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      r_data_reg <= rd_value;
    end else if (rt_wait_reg) begin
      r_resp_reg <= RESP_OKAY;
      r_data_reg <= rt_word_value;
    end
  end

endmodule
