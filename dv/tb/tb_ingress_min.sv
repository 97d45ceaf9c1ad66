module tb_ingress_min;

  tb_ingress #(.Cfg(pd_pkg::PdMinCfg)) u_tb ();

endmodule
