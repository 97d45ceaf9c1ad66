// The merge node of the default build that joins the violations of the two
// subchannels (four records), with the buffer of the node above it that reads
// its selection, for a layout run of one node alone. The leaves' batches are
// registered here, which leaves out the leaves' key logic. The upper node's
// read offsets, pops and frees are registered too, so that no path runs from
// an input port to an output port under both port delays.
module pd_merge_viol_default #(
  localparam int unsigned RelBits  = 10,
  localparam int unsigned KeyWidth = RelBits + 2 + $bits(pd_pkg::pd_class_e)
                                     + $bits(pd_pkg::pd_subch_t),
  localparam int unsigned Spare    = 32 - (KeyWidth + $bits(pd_pkg::pd_rec_t)) % 32,
  localparam int unsigned Width    = 4,
  localparam int unsigned WidthA   = 2,
  localparam int unsigned WidthB   = 2,
  localparam int unsigned Window   = 5
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,
  input  logic                                             step_i,
  input  logic                                             jump_i,
  input  logic            [WidthA-1:0][KeyWidth-1:0]       a_keys_i,
  input  pd_pkg::pd_rec_t [WidthA-1:0]                     a_recs_i,
  input  logic            [$clog2(WidthA+1)-1:0]           a_count_i,
  input  logic            [KeyWidth-1:0]                   a_bound_i,
  output logic                                             a_ready_o,
  input  logic            [WidthB-1:0][KeyWidth-1:0]       b_keys_i,
  input  pd_pkg::pd_rec_t [WidthB-1:0]                     b_recs_i,
  input  logic            [$clog2(WidthB+1)-1:0]           b_count_i,
  input  logic            [KeyWidth-1:0]                   b_bound_i,
  output logic                                             b_ready_o,
  output logic            [Window:0]                       window_valid_o,
  output logic            [Window:0][KeyWidth-1:0]         window_keys_o,
  output logic            [KeyWidth-1:0]                   out_bound_o,
  input  logic            [Window-1:0]                     pop_i,
  input  logic            [Window-1:0]                     free_i,
  input  logic            [Window-1:0][$clog2(Window)-1:0] read_offset_i,
  output pd_pkg::pd_rec_t [Window-1:0]                     read_recs_o
);

  typedef struct packed {
    logic [Spare-1:0] spare;
    logic [KeyWidth-1:0] key;
    pd_pkg::pd_rec_t rec;
  } entry_t;

  // registered leaf batches and controls
  entry_t [WidthA-1:0]                    a_entries_q;
  logic   [$clog2(WidthA+1)-1:0]          a_count_q;
  logic   [KeyWidth-1:0]                  a_bound_q;
  entry_t [WidthB-1:0]                    b_entries_q;
  logic   [$clog2(WidthB+1)-1:0]          b_count_q;
  logic   [KeyWidth-1:0]                  b_bound_q;
  logic                                   step_q;
  logic                                   jump_q;
  logic   [Window-1:0]                    pop_q;
  logic   [Window-1:0]                    free_q;
  logic   [Window-1:0][$clog2(Window)-1:0] read_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_entries_q   <= '0;
      a_count_q     <= '0;
      a_bound_q     <= '0;
      b_entries_q   <= '0;
      b_count_q     <= '0;
      b_bound_q     <= '0;
      step_q        <= 1'b0;
      jump_q        <= 1'b0;
      pop_q         <= '0;
      free_q        <= '0;
      read_offset_q <= '0;
    end else begin
      for (int slot = 0; slot < WidthA; slot++) begin
        a_entries_q[slot].key <= a_keys_i[slot];
        a_entries_q[slot].rec <= a_recs_i[slot];
      end
      for (int slot = 0; slot < WidthB; slot++) begin
        b_entries_q[slot].key <= b_keys_i[slot];
        b_entries_q[slot].rec <= b_recs_i[slot];
      end
      a_count_q     <= a_count_i;
      a_bound_q     <= a_bound_i;
      b_count_q     <= b_count_i;
      b_bound_q     <= b_bound_i;
      step_q        <= step_i;
      jump_q        <= jump_i;
      pop_q         <= pop_i;
      free_q        <= free_i;
      read_offset_q <= read_offset_i;
    end
  end

  entry_t [Width-1:0]              out_entries;
  logic   [$clog2(Width+1)-1:0]    out_count;
  logic                            out_ready;
  logic   [$clog2(2*Window+3*Width)-1:0] read_ptr;
  entry_t [Window-1:0]             read_entries;

  pd_merge_node #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .Inputs  (2),
    .WidthIn (WidthA),
    .Direct  (2'b11),
    .Window  (Width),
    .Width   (Width)
  ) u_node (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .step_i       (step_q),
    .jump_i       (jump_q),
    .in_entries_i ({b_entries_q, a_entries_q}),
    .in_count_i   ({b_count_q, a_count_q}),
    .in_bound_i   ({b_bound_q, a_bound_q}),
    .in_ahead_i   ({b_bound_q, a_bound_q}),
    .in_ready_o   ({b_ready_o, a_ready_o}),
    .out_entries_o(out_entries),
    .out_count_o  (out_count),
    .out_bound_o  (out_bound_o),
    .out_ready_i  (out_ready)
  );

  // the upper node's buffer on this side, which sees the selection's keys
  // in the clock they are registered
  pd_merge_buffer #(
    .entry_t (entry_t),
    .KeyWidth(KeyWidth),
    .RelBits (RelBits),
    .WidthIn (Width),
    .Window  (Window),
    .Reads   (Window),
    .Direct  (1'b0)
  ) u_parent (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_i        (step_q),
    .in_entries_i  (out_entries),
    .in_count_i    (out_count),
    .ready_o       (out_ready),
    .window_valid_o(window_valid_o),
    .window_keys_o (window_keys_o),
    .window_lens_o (),
    .read_ptr_o    (read_ptr),
    .pop_i         (pop_q),
    .free_i        (free_q),
    .read_base_i   (read_ptr),
    .read_offset_i (read_offset_q),
    .read_data_o   (read_entries)
  );

  always_comb begin
    for (int slot = 0; slot < Window; slot++) begin
      read_recs_o[slot] = read_entries[slot].rec;
    end
  end

endmodule
