module tb_chanest_mon1;

  tb_chanest #(.NumAnt(1)) u_tb ();

endmodule
