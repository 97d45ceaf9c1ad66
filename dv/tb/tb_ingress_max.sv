module tb_ingress_max;

  tb_ingress #(.Cfg(pd_pkg::PdMaxCfg)) u_tb ();

endmodule
