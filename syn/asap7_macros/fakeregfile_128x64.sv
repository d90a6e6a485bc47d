// simulation model of the register-file macro, pins as in its LEF and Liberty
module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  localparam int unsigned Depth = 128;

  logic [63:0] memory[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // output held between reads, unknown on a same-edge write to the read row
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end
  end

endmodule
