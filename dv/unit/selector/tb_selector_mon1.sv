// Loader and selector testbench top for one antenna, as in MON1.
module tb_selector_mon1;

  tb_selector #(.NumAnt(1)) u_tb ();

endmodule
