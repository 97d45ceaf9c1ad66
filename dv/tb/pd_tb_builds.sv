module tb_top_min;
  tb_top #(
    .Cfg(pd_pkg::PdMinCfg)
  ) tb ();
endmodule

module tb_top_max;
  tb_top #(
    .Cfg(pd_pkg::PdMaxCfg)
  ) tb ();
endmodule

// default build with 64-bit timestamps
module tb_top_ts64;
  function automatic pd_pkg::pd_cfg_t wide_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.TsWidth = 64;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(wide_cfg())
  ) tb ();
endmodule

// minimum build with the AXI drain, the only build with a 128-bit drain
module tb_top_axi128;
  function automatic pd_pkg::pd_cfg_t drain_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdMinCfg;
    cfg.HasAxiDrain = 1'b1;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(drain_cfg())
  ) tb ();
endmodule

// default build with one unit left out
module tb_top_no_codec;
  function automatic pd_pkg::pd_cfg_t build_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.HasCodec = 1'b0;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(build_cfg())
  ) tb ();
endmodule

module tb_top_no_checker;
  function automatic pd_pkg::pd_cfg_t build_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.HasChecker = 1'b0;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(build_cfg())
  ) tb ();
endmodule

module tb_top_no_stats;
  function automatic pd_pkg::pd_cfg_t build_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.HasStats = 1'b0;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(build_cfg())
  ) tb ();
endmodule

module tb_top_no_axi;
  function automatic pd_pkg::pd_cfg_t build_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.HasAxiDrain = 1'b0;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(build_cfg())
  ) tb ();
endmodule

// default build with the smallest buffer, for short runs that fill or wrap it
module tb_top_buf64;
  function automatic pd_pkg::pd_cfg_t small_buffer_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdDefaultCfg;
    cfg.BufferKiB = 64;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(small_buffer_cfg())
  ) tb ();
endmodule

// minimum sizes with every unit built in, the build whose netlist is run
module tb_top_reduced;
  function automatic pd_pkg::pd_cfg_t reduced_cfg();
    pd_pkg::pd_cfg_t cfg;
    cfg = pd_pkg::PdMinCfg;
    cfg.HasCodec = 1'b1;
    cfg.HasChecker = 1'b1;
    cfg.HasStats = 1'b1;
    cfg.HasAxiDrain = 1'b1;
    return cfg;
  endfunction

  tb_top #(
    .Cfg(reduced_cfg())
  ) tb ();
endmodule
