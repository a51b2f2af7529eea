module tb_chanest_mon4;

  tb_chanest #(.NumAnt(4)) u_tb ();

endmodule
