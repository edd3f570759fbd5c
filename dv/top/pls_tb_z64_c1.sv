// Testbench top with Z = 64, 1 decoder core and 1 bit-flipping engine.

module pls_tb_z64_c1;

  pls_tb #(
      .Z(64),
      .NUM_CORES(1),
      .BF_ENGINES(1)
  ) u_tb ();

endmodule
