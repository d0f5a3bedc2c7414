// FIR start taps above P = 8
//
// Included inside a module body after its parameter NTAPS is declared.

// low-pass tap at a distance from the centre tap
function signed [15:0] zm_start_tap;
  input integer distance;
  integer ntaps;
  begin
    ntaps = NTAPS;
    zm_start_tap = 16'sd0;
    if (ntaps <= 7) begin
      case (distance)
        0: zm_start_tap = 16'sd10534;
        1: zm_start_tap = 16'sd5130;
        2: zm_start_tap = -16'sd1421;
        3: zm_start_tap = -16'sd784;
        default: zm_start_tap = 16'sd0;
      endcase
    end else if (ntaps <= 11) begin
      case (distance)
        0: zm_start_tap = 16'sd9688;
        1: zm_start_tap = 16'sd4716;
        2: zm_start_tap = -16'sd1307;
        3: zm_start_tap = -16'sd721;
        4: zm_start_tap = 16'sd660;
        default: zm_start_tap = 16'sd0;
      endcase
    end else if (ntaps <= 13) begin
      case (distance)
        0: zm_start_tap = 16'sd9900;
        1: zm_start_tap = 16'sd4819;
        2: zm_start_tap = -16'sd1335;
        3: zm_start_tap = -16'sd737;
        4: zm_start_tap = 16'sd674;
        6: zm_start_tap = -16'sd179;
        default: zm_start_tap = 16'sd0;
      endcase
    end else begin
      case (distance)
        0: zm_start_tap = 16'sd9838;
        1: zm_start_tap = 16'sd4790;
        2: zm_start_tap = -16'sd1327;
        3: zm_start_tap = -16'sd732;
        4: zm_start_tap = 16'sd670;
        6: zm_start_tap = -16'sd178;
        7: zm_start_tap = 16'sd50;
        default: zm_start_tap = 16'sd0;
      endcase
    end
  end
endfunction
