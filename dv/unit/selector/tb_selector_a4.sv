// Loader and selector testbench top for four antennas and eight streams.
module tb_selector_a4;

  tb_selector #(.NumAnt(4)) u_tb ();

endmodule
