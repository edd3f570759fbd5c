// Buffer manager model: back-pressure on decoded data and completions.

module pls_tb_bufmgr (
    input  wire clk,
    input  wire quiet,  // reset with the block
    input  wire s_data_tvalid,
    output reg  s_data_tready,
    input  wire s_cpl_valid,
    output reg  s_cpl_ready
);

  import pls_tb_pkg::*;

  always @(posedge clk) begin
    if (quiet) begin
      s_data_tready <= 1'b0;
      s_cpl_ready <= 1'b0;
    end else begin
      s_data_tready <= !data_hold && ($urandom_range(99, 0) < data_ready_pct);
      s_cpl_ready <= ($urandom_range(99, 0) < cpl_ready_pct);
    end
  end

endmodule
