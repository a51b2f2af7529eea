module tb_regs_mon4;

  tb_regs #(
      .NumAnt     (4),
      .HasCombiner(1'b1),
      .HasDma     (1'b1)
  ) u_tb ();

endmodule
