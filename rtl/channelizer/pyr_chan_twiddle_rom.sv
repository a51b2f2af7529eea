// FFT twiddle table of the channelizer, written by gen_chan_roms.py.
module pyr_chan_twiddle_rom (
    input  logic        [ 5:0] index,
    output logic signed [15:0] tw_re,
    output logic signed [15:0] tw_im
);

  always_comb begin
    unique case (index)
      6'd0: {tw_re, tw_im} = {16'sd16384, 16'sd0};
      6'd1: {tw_re, tw_im} = {16'sd16305, -16'sd1606};
      6'd2: {tw_re, tw_im} = {16'sd16069, -16'sd3196};
      6'd3: {tw_re, tw_im} = {16'sd15679, -16'sd4756};
      6'd4: {tw_re, tw_im} = {16'sd15137, -16'sd6270};
      6'd5: {tw_re, tw_im} = {16'sd14449, -16'sd7723};
      6'd6: {tw_re, tw_im} = {16'sd13623, -16'sd9102};
      6'd7: {tw_re, tw_im} = {16'sd12665, -16'sd10394};
      6'd8: {tw_re, tw_im} = {16'sd11585, -16'sd11585};
      6'd9: {tw_re, tw_im} = {16'sd10394, -16'sd12665};
      6'd10: {tw_re, tw_im} = {16'sd9102, -16'sd13623};
      6'd11: {tw_re, tw_im} = {16'sd7723, -16'sd14449};
      6'd12: {tw_re, tw_im} = {16'sd6270, -16'sd15137};
      6'd13: {tw_re, tw_im} = {16'sd4756, -16'sd15679};
      6'd14: {tw_re, tw_im} = {16'sd3196, -16'sd16069};
      6'd15: {tw_re, tw_im} = {16'sd1606, -16'sd16305};
      6'd16: {tw_re, tw_im} = {16'sd0, -16'sd16384};
      6'd17: {tw_re, tw_im} = {-16'sd1606, -16'sd16305};
      6'd18: {tw_re, tw_im} = {-16'sd3196, -16'sd16069};
      6'd19: {tw_re, tw_im} = {-16'sd4756, -16'sd15679};
      6'd20: {tw_re, tw_im} = {-16'sd6270, -16'sd15137};
      6'd21: {tw_re, tw_im} = {-16'sd7723, -16'sd14449};
      6'd22: {tw_re, tw_im} = {-16'sd9102, -16'sd13623};
      6'd23: {tw_re, tw_im} = {-16'sd10394, -16'sd12665};
      6'd24: {tw_re, tw_im} = {-16'sd11585, -16'sd11585};
      6'd25: {tw_re, tw_im} = {-16'sd12665, -16'sd10394};
      6'd26: {tw_re, tw_im} = {-16'sd13623, -16'sd9102};
      6'd27: {tw_re, tw_im} = {-16'sd14449, -16'sd7723};
      6'd28: {tw_re, tw_im} = {-16'sd15137, -16'sd6270};
      6'd29: {tw_re, tw_im} = {-16'sd15679, -16'sd4756};
      6'd30: {tw_re, tw_im} = {-16'sd16069, -16'sd3196};
      6'd31: {tw_re, tw_im} = {-16'sd16305, -16'sd1606};
      6'd32: {tw_re, tw_im} = {-16'sd16384, 16'sd0};
      6'd33: {tw_re, tw_im} = {-16'sd16305, 16'sd1606};
      6'd34: {tw_re, tw_im} = {-16'sd16069, 16'sd3196};
      6'd35: {tw_re, tw_im} = {-16'sd15679, 16'sd4756};
      6'd36: {tw_re, tw_im} = {-16'sd15137, 16'sd6270};
      6'd37: {tw_re, tw_im} = {-16'sd14449, 16'sd7723};
      6'd38: {tw_re, tw_im} = {-16'sd13623, 16'sd9102};
      6'd39: {tw_re, tw_im} = {-16'sd12665, 16'sd10394};
      6'd40: {tw_re, tw_im} = {-16'sd11585, 16'sd11585};
      6'd41: {tw_re, tw_im} = {-16'sd10394, 16'sd12665};
      6'd42: {tw_re, tw_im} = {-16'sd9102, 16'sd13623};
      6'd43: {tw_re, tw_im} = {-16'sd7723, 16'sd14449};
      6'd44: {tw_re, tw_im} = {-16'sd6270, 16'sd15137};
      6'd45: {tw_re, tw_im} = {-16'sd4756, 16'sd15679};
      default: {tw_re, tw_im} = {16'sd16384, 16'sd0};
    endcase
  end

endmodule
