module tb_scheduler_mon1;

  tb_scheduler #(.NumAnt(1)) u_tb ();

endmodule
