module tb_core_z64;

  tb_core #(.Z(64)) u_tb ();

endmodule
