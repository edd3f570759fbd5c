// Simulation model of the ASAP7 128 x 64 register-file macro with one read and one write port.

// The macro comes with LEF and Liberty only. A read in the cycle of a write to the same row
// returns the old row, and the read data is held until the next read.
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        rclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam integer WIDTH = 64;
  localparam integer DEPTH = 128;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
