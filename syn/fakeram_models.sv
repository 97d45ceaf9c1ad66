// Simulation models of the ASAP7 fakeram macros that pd_sram_1p uses. Read
// data follows the clock edge of the read and holds until the next read; a
// write leaves it as it was.

module fakeram7_256x256 (
  output reg  [255:0] rd_out,
  input  wire [  7:0] addr_in,
  input  wire         we_in,
  input  wire [255:0] wd_in,
  input  wire         clk,
  input  wire         ce_in
);

  reg [255:0] words[256];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        words[addr_in] <= wd_in;
      end else begin
        rd_out <= words[addr_in];
      end
    end
  end

endmodule

module fakeram7_64x256 (
  output reg  [255:0] rd_out,
  input  wire [  5:0] addr_in,
  input  wire         we_in,
  input  wire [255:0] wd_in,
  input  wire         clk,
  input  wire         ce_in
);

  reg [255:0] words[64];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        words[addr_in] <= wd_in;
      end else begin
        rd_out <= words[addr_in];
      end
    end
  end

endmodule
