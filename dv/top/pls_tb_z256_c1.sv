// Testbench top with Z = 256 and 1 decoder core.

module pls_tb_z256_c1;

  pls_tb #(
      .Z(256),
      .NUM_CORES(1),
      .BF_ENGINES(2)
  ) u_tb ();

endmodule
