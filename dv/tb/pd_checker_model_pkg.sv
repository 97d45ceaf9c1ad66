package pd_checker_model_pkg;

  // timing reference model
  import "DPI-C" function int pdtm_new(input int num_subch, input int num_ranks,
                                       input int num_groups, input int num_banks,
                                       input int ts_width);
  import "DPI-C" function void pdtm_reset(input int handle);
  import "DPI-C" function void pdtm_set_timing(input int handle, input int index, input int value);
  import "DPI-C" function void pdtm_set_rule_enable(input int handle, input longint mask);
  import "DPI-C" function void pdtm_set_margin_mask(input int handle, input longint mask);
  import "DPI-C" function void pdtm_set_enable(input int handle, input int enable);
  import "DPI-C" function void pdtm_clock_begin(input int handle);
  import "DPI-C" function void pdtm_load(input int handle, input longint load_itime,
                                         input longint load_ts);
  import "DPI-C" function void pdtm_drop(input int handle, input int subch, input int ranks,
                                         input longint first_itime, input longint last_itime);
  import "DPI-C" function int pdtm_command(input int handle, input int subch, input int lane,
                                           input int cmd, input int ap, input int rank,
                                           input int group, input int bank, input int addr,
                                           input longint itime, input longint ts,
                                           output int row_known, output int row);
  import "DPI-C" function void pdtm_released(input int handle, input int subch,
                                             input longint released);
  import "DPI-C" function void pdtm_clock_end(input int handle);
  import "DPI-C" function int pdtm_event_count(input int handle);
  import "DPI-C" function void pdtm_event(input int handle, input int index, output int subch,
                                          output int lane, output int rule, output longint others,
                                          output int rank, output int group, output int bank,
                                          output int first_cmd, output int second_cmd,
                                          output longint first_itime, output longint second_itime,
                                          output longint first_ts, output longint second_ts,
                                          output int straddle, output int measured,
                                          output int programmed);
  import "DPI-C" function int pdtm_viol_inc(input int handle, input int rule);
  import "DPI-C" function int pdtm_skipped_inc(input int handle);
  import "DPI-C" function longint pdtm_viol_total(input int handle, input int rule);
  import "DPI-C" function longint pdtm_skipped_total(input int handle);
  import "DPI-C" function longint pdtm_checked_total(input int handle, input int rule);
  import "DPI-C" function longint pdtm_error_count(input int handle);
  import "DPI-C" function int pdtm_min_margin(input int handle, input int rule, output int margin,
                                              output int subch, output int rank, output int group,
                                              output int bank, output longint ts);
  import "DPI-C" function void pdtm_min_clear(input int handle, input int rule);
  import "DPI-C" function int pdtm_margin_sample(input int handle, output int margin,
                                                 output int rule, output int subch,
                                                 output int rank, output int group,
                                                 output int bank, output longint ts,
                                                 output int ties);
  import "DPI-C" function int pdtm_margin_sample_tie(input int handle, input int index,
                                                     output longint ts);
  import "DPI-C" function int pdtm_last_check(input int handle, input int rule, output int margin);
  import "DPI-C" function longint pdtm_last_skips(input int handle);
  import "DPI-C" function int pdtm_debt(input int handle, input int subch, input int rank,
                                        output longint debt);

endpackage
