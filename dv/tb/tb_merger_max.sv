module tb_merger_max;

  tb_merger #(.Cfg(pd_pkg::PdMaxCfg)) u_tb ();

endmodule
