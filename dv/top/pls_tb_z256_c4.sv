// Testbench top with Z = 256 and 4 decoder cores.

module pls_tb_z256_c4;

  pls_tb #(
      .Z(256),
      .NUM_CORES(4),
      .BF_ENGINES(2)
  ) u_tb ();

endmodule
