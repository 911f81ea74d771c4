// Carrier cosine and sine table, 32 steps at amplitude 6.
module lmk_corr_table
  import lmk_corr_pkg::*;
(
    input logic [CARR_INDEX_W-1:0] index_i,
    output logic signed [TRIG_W-1:0] cos_o,
    output logic signed [TRIG_W-1:0] sin_o
);

  `include "lmk_assert.svh"

  // Generated: round(6 cos(2 pi k / 32)) and round(6 sin(2 pi k / 32)), half away from zero
  always_comb begin
    unique case (index_i)
      CARR_INDEX_W'(0): begin
        cos_o = TRIG_W'(6);
        sin_o = TRIG_W'(0);
      end
      CARR_INDEX_W'(1): begin
        cos_o = TRIG_W'(6);
        sin_o = TRIG_W'(1);
      end
      CARR_INDEX_W'(2): begin
        cos_o = TRIG_W'(6);
        sin_o = TRIG_W'(2);
      end
      CARR_INDEX_W'(3): begin
        cos_o = TRIG_W'(5);
        sin_o = TRIG_W'(3);
      end
      CARR_INDEX_W'(4): begin
        cos_o = TRIG_W'(4);
        sin_o = TRIG_W'(4);
      end
      CARR_INDEX_W'(5): begin
        cos_o = TRIG_W'(3);
        sin_o = TRIG_W'(5);
      end
      CARR_INDEX_W'(6): begin
        cos_o = TRIG_W'(2);
        sin_o = TRIG_W'(6);
      end
      CARR_INDEX_W'(7): begin
        cos_o = TRIG_W'(1);
        sin_o = TRIG_W'(6);
      end
      CARR_INDEX_W'(8): begin
        cos_o = TRIG_W'(0);
        sin_o = TRIG_W'(6);
      end
      CARR_INDEX_W'(9): begin
        cos_o = -TRIG_W'(1);
        sin_o = TRIG_W'(6);
      end
      CARR_INDEX_W'(10): begin
        cos_o = -TRIG_W'(2);
        sin_o = TRIG_W'(6);
      end
      CARR_INDEX_W'(11): begin
        cos_o = -TRIG_W'(3);
        sin_o = TRIG_W'(5);
      end
      CARR_INDEX_W'(12): begin
        cos_o = -TRIG_W'(4);
        sin_o = TRIG_W'(4);
      end
      CARR_INDEX_W'(13): begin
        cos_o = -TRIG_W'(5);
        sin_o = TRIG_W'(3);
      end
      CARR_INDEX_W'(14): begin
        cos_o = -TRIG_W'(6);
        sin_o = TRIG_W'(2);
      end
      CARR_INDEX_W'(15): begin
        cos_o = -TRIG_W'(6);
        sin_o = TRIG_W'(1);
      end
      CARR_INDEX_W'(16): begin
        cos_o = -TRIG_W'(6);
        sin_o = TRIG_W'(0);
      end
      CARR_INDEX_W'(17): begin
        cos_o = -TRIG_W'(6);
        sin_o = -TRIG_W'(1);
      end
      CARR_INDEX_W'(18): begin
        cos_o = -TRIG_W'(6);
        sin_o = -TRIG_W'(2);
      end
      CARR_INDEX_W'(19): begin
        cos_o = -TRIG_W'(5);
        sin_o = -TRIG_W'(3);
      end
      CARR_INDEX_W'(20): begin
        cos_o = -TRIG_W'(4);
        sin_o = -TRIG_W'(4);
      end
      CARR_INDEX_W'(21): begin
        cos_o = -TRIG_W'(3);
        sin_o = -TRIG_W'(5);
      end
      CARR_INDEX_W'(22): begin
        cos_o = -TRIG_W'(2);
        sin_o = -TRIG_W'(6);
      end
      CARR_INDEX_W'(23): begin
        cos_o = -TRIG_W'(1);
        sin_o = -TRIG_W'(6);
      end
      CARR_INDEX_W'(24): begin
        cos_o = TRIG_W'(0);
        sin_o = -TRIG_W'(6);
      end
      CARR_INDEX_W'(25): begin
        cos_o = TRIG_W'(1);
        sin_o = -TRIG_W'(6);
      end
      CARR_INDEX_W'(26): begin
        cos_o = TRIG_W'(2);
        sin_o = -TRIG_W'(6);
      end
      CARR_INDEX_W'(27): begin
        cos_o = TRIG_W'(3);
        sin_o = -TRIG_W'(5);
      end
      CARR_INDEX_W'(28): begin
        cos_o = TRIG_W'(4);
        sin_o = -TRIG_W'(4);
      end
      CARR_INDEX_W'(29): begin
        cos_o = TRIG_W'(5);
        sin_o = -TRIG_W'(3);
      end
      CARR_INDEX_W'(30): begin
        cos_o = TRIG_W'(6);
        sin_o = -TRIG_W'(2);
      end
      CARR_INDEX_W'(31): begin
        cos_o = TRIG_W'(6);
        sin_o = -TRIG_W'(1);
      end
      default: begin
        cos_o = '0;
        sin_o = '0;
      end
    endcase
  end

endmodule
