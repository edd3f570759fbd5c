// Testbench top with Z = 64 and 4 decoder cores.

module pls_tb_z64_c4;

  pls_tb #(
      .Z(64),
      .NUM_CORES(4),
      .BF_ENGINES(2)
  ) u_tb ();

endmodule
