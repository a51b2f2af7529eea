module tb_regs_mon1;

  tb_regs #(
      .NumAnt     (1),
      .HasCombiner(1'b0),
      .HasDma     (1'b0)
  ) u_tb ();

endmodule
