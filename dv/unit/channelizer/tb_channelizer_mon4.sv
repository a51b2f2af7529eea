// Four-antenna channelizer testbench.
module tb_channelizer_mon4;

  tb_channelizer #(.NumAnt(4)) u_tb ();

endmodule
