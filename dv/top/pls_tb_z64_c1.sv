// Testbench top with Z = 64 and 1 decoder core.

module pls_tb_z64_c1;

  pls_tb #(
      .Z(64),
      .NUM_CORES(1)
  ) u_tb ();

endmodule
