module pd_sram_1p #(
  parameter  int unsigned Depth     = 256,
  parameter  int unsigned Width     = 512,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  // ASAP7 fakeram macros, 64 or 256 words of 256 bits, tiled in rows and columns
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = Width / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  if (Width % MacroWidth != 0) begin : g_bad_width
    $error("pd_sram_1p: width %0d is not a multiple of %0d", Width, MacroWidth);
  end

  logic [MacroAddrWidth-1:0]            macro_addr;
  logic [      RowWidth-1:0]            row;
  logic [          Rows-1:0][Width-1:0] row_data;

  if (Rows > 1) begin : g_rows
    logic [RowWidth-1:0] read_row_q;

    assign macro_addr = addr_i[MacroAddrWidth-1:0];
    assign row        = addr_i[AddrWidth-1:MacroAddrWidth];

    // row of the last read selects the output
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_data[read_row_q];
  end else begin : g_one_row
    logic unused_reset;

    if (AddrWidth < MacroAddrWidth) begin : g_short_address
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr_i};
    end else begin : g_full_address
      assign macro_addr = addr_i;
    end
    assign row          = '0;
    assign rdata_o      = row_data[0];
    assign unused_reset = rst_ni;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MacroDepth == 256) begin : g_deep
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (row == RowWidth'(r))),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_i[c*MacroWidth+:MacroWidth]),
          .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_shallow
        fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (row == RowWidth'(r))),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_i[c*MacroWidth+:MacroWidth]),
          .rd_out (row_data[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

`else

  // behavioural model: read data one clock after the request, held until the next read
  logic [Width-1:0] memory[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory[addr_i] <= wdata_i;
      end else begin
        rdata_o <= memory[addr_i];
      end
    end
  end

  // the reset only matters to the macro build
  logic unused_reset;
  assign unused_reset = rst_ni;

  ap_address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> int'(addr_i) < Depth)
  else $error("pd_sram_1p: address %0d beyond depth %0d", addr_i, Depth);

`endif

endmodule
