// Two-entry skid buffer with registered ready and registered output.
module pyr_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             out_free;
  logic             out_load;
  logic             skid_load;

  // Ready is low while in reset and high from the first cycle after release.
  assign in_ready  = rst_n && !skid_valid_q;
  assign in_fire   = in_valid && in_ready;
  assign out_free  = !out_valid_q || out_ready;
  assign out_load  = out_free && (skid_valid_q || in_fire);
  assign skid_load = in_fire && !out_free;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= out_load;
      end
      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (out_free) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
