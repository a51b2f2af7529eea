// Four-antenna front-end chain testbench.
module tb_sched_chain_mon4;

  tb_sched_chain #(.NumAnt(4)) u_tb ();

endmodule
