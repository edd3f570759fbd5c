// Simulation model of the ASAP7 one-port 256 x 256 SRAM macro.

// The macro comes with LEF and Liberty only. The read is taken as registered and held until the
// next read, and a write leaves the read data alone, as the RAM wrapper's flop form behaves.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam integer WIDTH = 256;
  localparam integer DEPTH = 256;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
