// Assertions on pyr_derotator: fixed latency and the tag kept with its sample.
module pyr_derotator_chk #(
    parameter int unsigned TagW = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            regs_dp_clear,
    input logic            in_valid,
    input logic [TagW-1:0] in_tag,
    input logic            out_valid,
    input logic [TagW-1:0] out_tag
);

  // Valid history, cleared with the datapath
  logic [2:0] in_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
    end else if (regs_dp_clear) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= {in_valid_q[1:0], in_valid};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == in_valid_q[2]);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    in_valid ##1 !regs_dp_clear ##1 !regs_dp_clear ##1 !regs_dp_clear |-> out_tag == $past(
      in_tag, 3
  ));

endmodule

bind pyr_derotator pyr_derotator_chk #(
    .TagW(TagW)
) u_pyr_derotator_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_dp_clear(regs_dp_clear),
    .in_valid     (in_valid),
    .in_tag       (in_tag),
    .out_valid    (out_valid),
    .out_tag      (out_tag)
);
