// Fine Doppler rotation table of the acquisition engine, written by gen_twiddle.py
module grd_acq_rotation_rom (
    input  logic        [5:0] i_index,
    output logic signed [7:0] o_cos,
    output logic signed [7:0] o_sin
);

  always_comb begin
    case (i_index)
      6'd0: begin
        o_cos = 8'sd127;
        o_sin = 8'sd0;
      end
      6'd1: begin
        o_cos = 8'sd126;
        o_sin = 8'sd12;
      end
      6'd2: begin
        o_cos = 8'sd125;
        o_sin = 8'sd25;
      end
      6'd3: begin
        o_cos = 8'sd122;
        o_sin = 8'sd37;
      end
      6'd4: begin
        o_cos = 8'sd117;
        o_sin = 8'sd49;
      end
      6'd5: begin
        o_cos = 8'sd112;
        o_sin = 8'sd60;
      end
      6'd6: begin
        o_cos = 8'sd106;
        o_sin = 8'sd71;
      end
      6'd7: begin
        o_cos = 8'sd98;
        o_sin = 8'sd81;
      end
      6'd8: begin
        o_cos = 8'sd90;
        o_sin = 8'sd90;
      end
      6'd9: begin
        o_cos = 8'sd81;
        o_sin = 8'sd98;
      end
      6'd10: begin
        o_cos = 8'sd71;
        o_sin = 8'sd106;
      end
      6'd11: begin
        o_cos = 8'sd60;
        o_sin = 8'sd112;
      end
      6'd12: begin
        o_cos = 8'sd49;
        o_sin = 8'sd117;
      end
      6'd13: begin
        o_cos = 8'sd37;
        o_sin = 8'sd122;
      end
      6'd14: begin
        o_cos = 8'sd25;
        o_sin = 8'sd125;
      end
      6'd15: begin
        o_cos = 8'sd12;
        o_sin = 8'sd126;
      end
      6'd16: begin
        o_cos = 8'sd0;
        o_sin = 8'sd127;
      end
      6'd17: begin
        o_cos = -8'sd12;
        o_sin = 8'sd126;
      end
      6'd18: begin
        o_cos = -8'sd25;
        o_sin = 8'sd125;
      end
      6'd19: begin
        o_cos = -8'sd37;
        o_sin = 8'sd122;
      end
      6'd20: begin
        o_cos = -8'sd49;
        o_sin = 8'sd117;
      end
      6'd21: begin
        o_cos = -8'sd60;
        o_sin = 8'sd112;
      end
      6'd22: begin
        o_cos = -8'sd71;
        o_sin = 8'sd106;
      end
      6'd23: begin
        o_cos = -8'sd81;
        o_sin = 8'sd98;
      end
      6'd24: begin
        o_cos = -8'sd90;
        o_sin = 8'sd90;
      end
      6'd25: begin
        o_cos = -8'sd98;
        o_sin = 8'sd81;
      end
      6'd26: begin
        o_cos = -8'sd106;
        o_sin = 8'sd71;
      end
      6'd27: begin
        o_cos = -8'sd112;
        o_sin = 8'sd60;
      end
      6'd28: begin
        o_cos = -8'sd117;
        o_sin = 8'sd49;
      end
      6'd29: begin
        o_cos = -8'sd122;
        o_sin = 8'sd37;
      end
      6'd30: begin
        o_cos = -8'sd125;
        o_sin = 8'sd25;
      end
      6'd31: begin
        o_cos = -8'sd126;
        o_sin = 8'sd12;
      end
      6'd32: begin
        o_cos = -8'sd127;
        o_sin = 8'sd0;
      end
      6'd33: begin
        o_cos = -8'sd126;
        o_sin = -8'sd12;
      end
      6'd34: begin
        o_cos = -8'sd125;
        o_sin = -8'sd25;
      end
      6'd35: begin
        o_cos = -8'sd122;
        o_sin = -8'sd37;
      end
      6'd36: begin
        o_cos = -8'sd117;
        o_sin = -8'sd49;
      end
      6'd37: begin
        o_cos = -8'sd112;
        o_sin = -8'sd60;
      end
      6'd38: begin
        o_cos = -8'sd106;
        o_sin = -8'sd71;
      end
      6'd39: begin
        o_cos = -8'sd98;
        o_sin = -8'sd81;
      end
      6'd40: begin
        o_cos = -8'sd90;
        o_sin = -8'sd90;
      end
      6'd41: begin
        o_cos = -8'sd81;
        o_sin = -8'sd98;
      end
      6'd42: begin
        o_cos = -8'sd71;
        o_sin = -8'sd106;
      end
      6'd43: begin
        o_cos = -8'sd60;
        o_sin = -8'sd112;
      end
      6'd44: begin
        o_cos = -8'sd49;
        o_sin = -8'sd117;
      end
      6'd45: begin
        o_cos = -8'sd37;
        o_sin = -8'sd122;
      end
      6'd46: begin
        o_cos = -8'sd25;
        o_sin = -8'sd125;
      end
      6'd47: begin
        o_cos = -8'sd12;
        o_sin = -8'sd126;
      end
      6'd48: begin
        o_cos = 8'sd0;
        o_sin = -8'sd127;
      end
      6'd49: begin
        o_cos = 8'sd12;
        o_sin = -8'sd126;
      end
      6'd50: begin
        o_cos = 8'sd25;
        o_sin = -8'sd125;
      end
      6'd51: begin
        o_cos = 8'sd37;
        o_sin = -8'sd122;
      end
      6'd52: begin
        o_cos = 8'sd49;
        o_sin = -8'sd117;
      end
      6'd53: begin
        o_cos = 8'sd60;
        o_sin = -8'sd112;
      end
      6'd54: begin
        o_cos = 8'sd71;
        o_sin = -8'sd106;
      end
      6'd55: begin
        o_cos = 8'sd81;
        o_sin = -8'sd98;
      end
      6'd56: begin
        o_cos = 8'sd90;
        o_sin = -8'sd90;
      end
      6'd57: begin
        o_cos = 8'sd98;
        o_sin = -8'sd81;
      end
      6'd58: begin
        o_cos = 8'sd106;
        o_sin = -8'sd71;
      end
      6'd59: begin
        o_cos = 8'sd112;
        o_sin = -8'sd60;
      end
      6'd60: begin
        o_cos = 8'sd117;
        o_sin = -8'sd49;
      end
      6'd61: begin
        o_cos = 8'sd122;
        o_sin = -8'sd37;
      end
      6'd62: begin
        o_cos = 8'sd125;
        o_sin = -8'sd25;
      end
      6'd63: begin
        o_cos = 8'sd126;
        o_sin = -8'sd12;
      end
      default: begin
        o_cos = '0;
        o_sin = '0;
      end
    endcase
  end

endmodule
