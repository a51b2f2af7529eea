// AGC gain mantissa table of the channelizer, written by gen_chan_roms.py.
module pyr_chan_gain_rom (
    input  logic [ 3:0] index,
    output logic [15:0] mantissa
);

  always_comb begin
    unique case (index)
      4'd0: mantissa = 16'd32768;
      4'd1: mantissa = 16'd34716;
      4'd2: mantissa = 16'd36781;
      4'd3: mantissa = 16'd38968;
      4'd4: mantissa = 16'd41285;
      4'd5: mantissa = 16'd43740;
      4'd6: mantissa = 16'd46341;
      4'd7: mantissa = 16'd49097;
      4'd8: mantissa = 16'd52016;
      4'd9: mantissa = 16'd55109;
      4'd10: mantissa = 16'd58386;
      4'd11: mantissa = 16'd61858;
      default: mantissa = 16'd32768;
    endcase
  end

endmodule
