// Top-level testbench, reduced configuration

module tb_top_reduced;

  tb_top #(.Cfg(ym_pkg::YmCfgReduced)) u_tb ();

endmodule
