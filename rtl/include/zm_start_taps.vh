// FIR start taps above P = 8
//
// Included inside a module body after its parameter NTAPS is declared.

// low-pass tap of a row of taps at a distance from the centre tap
function signed [15:0] zm_start_row_tap;
  input integer rows;
  input integer distance;
  begin
    zm_start_row_tap = 16'sd0;
    if (rows <= 1) begin
      if (distance == 0) begin
        zm_start_row_tap = 16'sd16384;
      end
    end else if (rows <= 3) begin
      case (distance)
        0: zm_start_row_tap = 16'sd8300;
        1: zm_start_row_tap = 16'sd4042;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end else if (rows <= 5) begin
      case (distance)
        0: zm_start_row_tap = 16'sd9614;
        1: zm_start_row_tap = 16'sd4682;
        2: zm_start_row_tap = -16'sd1297;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end else if (rows <= 7) begin
      case (distance)
        0: zm_start_row_tap = 16'sd10534;
        1: zm_start_row_tap = 16'sd5130;
        2: zm_start_row_tap = -16'sd1421;
        3: zm_start_row_tap = -16'sd784;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end else if (rows <= 11) begin
      case (distance)
        0: zm_start_row_tap = 16'sd9688;
        1: zm_start_row_tap = 16'sd4716;
        2: zm_start_row_tap = -16'sd1307;
        3: zm_start_row_tap = -16'sd721;
        4: zm_start_row_tap = 16'sd660;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end else if (rows <= 13) begin
      case (distance)
        0: zm_start_row_tap = 16'sd9900;
        1: zm_start_row_tap = 16'sd4819;
        2: zm_start_row_tap = -16'sd1335;
        3: zm_start_row_tap = -16'sd737;
        4: zm_start_row_tap = 16'sd674;
        6: zm_start_row_tap = -16'sd179;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end else begin
      case (distance)
        0: zm_start_row_tap = 16'sd9838;
        1: zm_start_row_tap = 16'sd4790;
        2: zm_start_row_tap = -16'sd1327;
        3: zm_start_row_tap = -16'sd732;
        4: zm_start_row_tap = 16'sd670;
        6: zm_start_row_tap = -16'sd178;
        7: zm_start_row_tap = 16'sd50;
        default: zm_start_row_tap = 16'sd0;
      endcase
    end
  end
endfunction

// low-pass tap of the full row of NTAPS
function signed [15:0] zm_start_tap;
  input integer distance;
  begin
    zm_start_tap = zm_start_row_tap(NTAPS, distance);
  end
endfunction
