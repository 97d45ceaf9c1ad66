module pd_raw_format #(
  parameter int unsigned Subch = 0
) (
  input  logic                                   escape_i,
  input  pd_pkg::pd_rec_t                        gap_i,
  input  pd_pkg::pd_lanes_t                      lanes_i,
  output pd_pkg::pd_rec_t   [pd_pkg::NumLanes:0] recs_o
);

  import pd_pkg::*;

  localparam int unsigned RowLsb = 18;
  localparam int unsigned ColLsb = 36;
  localparam int unsigned TsLsb = 47;
  localparam int unsigned RowValidBit = 95;

  pd_rec_t [NumLanes-1:0] command;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      pd_lane_t source;
      logic     column;
      logic     escaped;
      source  = lanes_i[lane];
      column  = source.cmd inside {CMD_RD, CMD_WR};
      escaped = escape_i && !(source.cmd inside {[CMD_ACT:CMD_PDX]});

      command[lane] = '0;
      if (source.valid) begin
        command[lane].valid       = 1'b1;
        command[lane].itime       = source.itime;
        command[lane].ts          = source.ts;
        command[lane].cls         = CLS_COMMAND;
        command[lane].subch       = pd_subch_t'(Subch);
        command[lane].len         = 6'(RawRecBytes);
        command[lane].data[5]     = source.ap;
        command[lane].data[8:6]   = pd_subch_t'(Subch);
        command[lane].data[12:9]  = source.rank;
        command[lane].data[15:13] = source.bg;
        command[lane].data[17:16] = source.bank;
        if (column) begin
          command[lane].data[RowLsb+:RowWidth] = source.row_known ? source.row : '0;
          command[lane].data[ColLsb+:ColWidth] = source.addr[ColWidth-1:0];
          command[lane].data[RowValidBit]      = source.row_known;
        end else begin
          command[lane].data[RowLsb+:RowWidth] = source.addr;
        end
        // A code outside the table would read as padding or as the kind of
        // another record, so it moves to col, which such a command leaves
        // zero, and the escape (all ones) takes its place.
        command[lane].data[4:0]       = source.cmd | {5{escaped}};
        command[lane].data[ColLsb+:5] |= source.cmd & {5{escaped}};
        command[lane].data[TsLsb+:RawTsWidth] = source.ts[RawTsWidth-1:0];
      end
    end
  end

  // the gap of a bundle precedes its commands
  always_comb begin
    if (gap_i.valid) begin
      recs_o = {command, gap_i};
    end else begin
      recs_o = {pd_rec_t'('0), command};
    end
  end

endmodule
