`include "pls_defs.vh"

module pls_core_slot_model #(
    parameter int Z = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                        ch_rd_en,
    input  logic [     `PLS_SLOT_W-1:0] ch_rd_slot,
    input  logic                        ch_rd_soft,
    input  logic                        ch_rd_set,
    input  logic [`PLS_BANK_ADDR_W-1:0] ch_rd_addr_a,
    input  logic [`PLS_BANK_ADDR_W-1:0] ch_rd_addr_b,
    output logic [    `PLS_BIN_W*Z-1:0] ch_rd_bins_a,
    output logic [    `PLS_BIN_W*Z-1:0] ch_rd_bins_b
);

  import pls_core_tb_pkg::*;

  localparam int Lat = `PLS_BUF_RD_LAT;

  // READ PIPELINE
  logic                        pipe_en    [Lat-1];
  int                          pipe_src   [Lat-1];
  logic [`PLS_BANK_ADDR_W-1:0] pipe_addr_a[Lat-1];
  logic [`PLS_BANK_ADDR_W-1:0] pipe_addr_b[Lat-1];

  function automatic logic [`PLS_BIN_W*Z-1:0] lookup(int source, int bank, int addr,
                                                     logic [`PLS_BIN_W*Z-1:0] previous);
    if (addr >= BankCols) return ~previous;
    return channel_bins[source][bank_column[bank][addr]][`PLS_BIN_W*Z-1:0];
  endfunction

  function automatic void note_read(int bank, int addr);
    int col;
    col = bank_column[bank][addr];
    column_read[col] = 1'b1;
    if (col >= format_cols(active_fmt)) begin
      report_error(
          $sformatf(
          "time %0t: %s decode reads column %0d from the slot", $time, format_name(active_fmt), col
          ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Lat - 1; stage++) pipe_en[stage] <= 1'b0;
    end else begin
      pipe_en[0] <= ch_rd_en;
      pipe_src[0] <= ch_rd_soft ? Slots + int'(ch_rd_set) : int'(ch_rd_slot);
      pipe_addr_a[0] <= ch_rd_addr_a;
      pipe_addr_b[0] <= ch_rd_addr_b;
      for (int stage = 1; stage < Lat - 1; stage++) begin
        pipe_en[stage] <= pipe_en[stage-1];
        pipe_src[stage] <= pipe_src[stage-1];
        pipe_addr_a[stage] <= pipe_addr_a[stage-1];
        pipe_addr_b[stage] <= pipe_addr_b[stage-1];
      end

      // Columns seen by the active decode, within its format
      if (ch_rd_en) begin
        if (int'(ch_rd_addr_a) < BankCols) note_read(0, int'(ch_rd_addr_a));
        if (int'(ch_rd_addr_b) < BankCols) note_read(1, int'(ch_rd_addr_b));
      end
    end
  end

  // Data is valid only in the cycle the latency names. Other cycles carry the
  // inverted previous word, so a core that samples late reads wrong bins.
  always @(posedge clk) begin
    if (pipe_en[Lat-2] && rst_n) begin
      ch_rd_bins_a <= lookup(pipe_src[Lat-2], 0, int'(pipe_addr_a[Lat-2]), ch_rd_bins_a);
      ch_rd_bins_b <= lookup(pipe_src[Lat-2], 1, int'(pipe_addr_b[Lat-2]), ch_rd_bins_b);
    end else begin
      ch_rd_bins_a <= ~ch_rd_bins_a;
      ch_rd_bins_b <= ~ch_rd_bins_b;
    end
  end

endmodule
