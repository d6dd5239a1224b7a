// Vectoring CORDIC and integer helpers

class bmcd_mon_math;
  static int ANGLES[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  // Angle in 2^-16 turn and magnitude with the CORDIC gain
  static function void cordic(longint x0, longint y0, output int angle, output longint magnitude);
    longint x;
    longint y;
    longint x_next;
    int z;
    if (!fits(x0, 26) || !fits(y0, 26))
      $fatal(1, "mon model: CORDIC input %0d, %0d beyond 26 bits", x0, y0);
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = 32768;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = (z + ANGLES[i]) % 65536;
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = (z - ANGLES[i] + 65536) % 65536;
      end
      x = x_next;
      if (!fits(x, 28) || !fits(y, 28)) $fatal(1, "mon model: CORDIC state beyond 28 bits");
    end
    angle = z;
    magnitude = x;
  endfunction

  static function bit fits(longint value, int bits);
    longint limit;
    limit = longint'(1) << (bits - 1);
    return value >= -limit && value < limit;
  endfunction

  static function int wrap16(longint value);
    longint low;
    low = value & 64'hffff;
    return (low >= 32768) ? int'(low - 65536) : int'(low);
  endfunction

  static function int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Two's complement wrap to a given width
  static function longint wrap(longint value, int bits);
    longint span;
    longint low;
    span = longint'(1) << bits;
    low  = value & (span - 1);
    return (low >= (span >> 1)) ? low - span : low;
  endfunction

  // round(65536 / m), which never ties for m below 2^17
  static function longint reciprocal(int m);
    return (longint'(131072) + m) / (2 * m);
  endfunction
endclass
