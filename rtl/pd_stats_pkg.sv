package pd_stats_pkg;

  // hot-row tables
  localparam int unsigned HotEntries = 64;
  localparam int unsigned HotCountWidth = 24;
  localparam int unsigned ActQueueDepth = 8;
  localparam int unsigned MinWindow = 1024;
  localparam int unsigned DefaultWindow = 65536;

  // pairs of the two top-k units, value in the upper bits
  localparam int unsigned MarginWidth = pd_pkg::SpacingWidth + 1;
  localparam int unsigned MarginTagWidth = 18;
  localparam int unsigned HotTagWidth = 30;

  typedef struct packed {
    logic signed [MarginWidth-1:0] value;
    logic [MarginTagWidth-1:0]     tag;
  } pd_margin_pair_t;

  typedef struct packed {
    logic [HotCountWidth-1:0] value;
    logic [HotTagWidth-1:0]   tag;
  } pd_hot_pair_t;

  // key of a hot-row table entry
  typedef struct packed {
    pd_pkg::pd_rank_t rank;
    pd_pkg::pd_bg_t   bg;
    pd_pkg::pd_bank_t bank;
    pd_pkg::pd_row_t  row;
  } pd_hot_key_t;

endpackage
