// One-antenna channelizer testbench.
module tb_channelizer_mon1;

  tb_channelizer #(.NumAnt(1)) u_tb ();

endmodule
