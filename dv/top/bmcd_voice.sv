// Burst voice of the beam model

// Largest pulse and burst that a voice holds, at the beam's span of 12 symbols
localparam int VOICE_TAPS = 2 * 12 * BMCD_UNIT_CYCLES + 1;
localparam int VOICE_SYMBOLS = PREAMBLE_HEADER + (1 << BMCD_PLAN_LEN_W);

// Pulse taps and symbols of one burst while it is on the beam, in fixed arrays. Verilator keeps a
// dynamic array in a deque and copies a class handle on every access through it, which made the
// beam sum the slowest part of the testbench. The products and their order are unchanged, so the
// samples are too.
class bmcd_voice;
  real taps[VOICE_TAPS];
  real symbol_re[VOICE_SYMBOLS];
  real symbol_im[VOICE_SYMBOLS];

  function new(bmcd_pulse pulse, real re[], real im[]);
    if (pulse.taps.size() > VOICE_TAPS || re.size() > VOICE_SYMBOLS)
      $fatal(1, "voice: %0d taps and %0d symbols do not fit", pulse.taps.size(), re.size());
    foreach (pulse.taps[i]) taps[i] = pulse.taps[i];
    foreach (re[k]) begin
      symbol_re[k] = re[k];
      symbol_im[k] = im[k];
    end
  endfunction

  // Sum symbols first to last, starting at tap index and stepping back one period per symbol
  function void accumulate(int index, int first, int last, int period, output real sum_re,
                           output real sum_im);
    real tap;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int j = first; j <= last; j++) begin
      tap = taps[index];
      sum_re += tap * symbol_re[j];
      sum_im += tap * symbol_im[j];
      index -= period;
    end
  endfunction
endclass
