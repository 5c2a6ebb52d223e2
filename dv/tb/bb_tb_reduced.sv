// Top-level testbench on the reduced build
module bb_tb_reduced;
  bb_tb #(
      .CFG(bb_pkg::BB_CFG_REDUCED)
  ) u_tb ();
endmodule
