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

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // entries sit in one packed vector, so no memory is inferred
  T       [Depth-1:0] entries_q;
  ptr_t               read_ptr_q;
  ptr_t               write_ptr_q;
  count_t             count_q;
  logic               push;
  logic               pop;

  assign push_ready_o = count_q != count_t'(Depth);
  assign pop_valid_o  = count_q != '0;
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  always_comb begin
    pop_data_o = entries_q[0];
    for (int entry = 1; entry < Depth; entry++) begin
      if (read_ptr_q == ptr_t'(entry)) begin
        pop_data_o = entries_q[entry];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (push && write_ptr_q == ptr_t'(entry)) begin
        entries_q[entry] <= push_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1);
  end

  ap_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= Depth);

  ap_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < count_t'(Depth));

  ap_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  ap_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_q == $past(
      count_q
  ) + count_t'($past(
      push
  )) - count_t'($past(
      pop
  )));

  ap_pop_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ));

  ap_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int'(write_ptr_q) - int'(read_ptr_q) + Depth) % Depth == int'(count_q) % Depth);
`endif

endmodule
