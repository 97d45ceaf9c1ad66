// Stands in for pd_fifo when tb_fifo runs on the synthesized netlists of
// syn/pd_fifo_d1.sv, _d3.sv and _d4.sv, which hold its 32-bit item.
module pd_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 4
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       push_valid_i,
  output logic                       push_ready_o,
  input  T                           push_data_i,
  output logic                       pop_valid_o,
  input  logic                       pop_ready_i,
  output T                           pop_data_o,
  output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned ItemWidth = 32;

  if ($bits(T) != ItemWidth) begin : g_width
    $fatal(
        1, "pd_fifo netlist: %0d-bit items, only %0d-bit ones were synthesized", $bits(T), ItemWidth
    );
  end

  case (Depth)
    1: begin : g_depth1
      pd_fifo_d1 u_netlist (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count_o)
      );
    end
    3: begin : g_depth3
      pd_fifo_d3 u_netlist (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count_o)
      );
    end
    4: begin : g_depth4
      pd_fifo_d4 u_netlist (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i),
        .push_ready_o(push_ready_o),
        .push_data_i (push_data_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (count_o)
      );
    end
    default:
    begin : g_depth
      $fatal(1, "pd_fifo netlist: depth %0d was not synthesized", Depth);
    end
  endcase

endmodule
