// Random strain-tone scenes of the backscatter synthesizer

class jd_rand_tone;
  rand bit [11:0] bin;
  rand bit [10:0] amplitude_mrad;
  rand bit [8:0] cycles_milli;
  rand bit [12:0] phase_mrad;

  // Window bins that a tone may sit at
  int unsigned max_bin = 1023;

  constraint c_tone {
    bin <= max_bin;
    amplitude_mrad inside {[20 : 1500]};
    cycles_milli inside {[5 : 480]};
    phase_mrad <= 6283;
    cycles_milli dist {
      [5 : 50] :/ 1,
      [51 : 400] :/ 2,
      [401 : 480] :/ 1
    };
  }

  function bit legal();
    return bin <= max_bin && amplitude_mrad >= 20 && amplitude_mrad <= 1500 && cycles_milli >= 5 &&
        cycles_milli <= 480 && phase_mrad <= 6283;
  endfunction
endclass

class jd_rand_scene;
  rand bit [2:0] tones;
  rand bit [10:0] pol_angle_mrad;
  rand bit [12:0] pol_phase_mrad;
  rand bit [9:0] pol_mix_permille;
  rand bit [9:0] density_permille;
  jd_rand_tone tone[$];

  int unsigned max_bin = 1023;

  constraint c_scene {
    tones inside {[1 : 4]};
    pol_angle_mrad <= 1571;
    pol_phase_mrad <= 6283;
    pol_mix_permille <= 1000;
    density_permille inside {[200 : 1000]};
    pol_mix_permille dist {
      0 := 2,
      1000 := 1,
      [1 : 999] :/ 2
    };
    pol_angle_mrad dist {
      0 := 1,
      1571 := 1,
      [1 : 1570] :/ 3
    };
    density_permille dist {
      1000 := 2,
      200 := 1,
      [201 : 999] :/ 2
    };
  }

  // Draw the tones one by one, because array sizes do not randomize reliably here
  function void post_randomize();
    tone.delete();
    for (int i = 0; i < int'(tones); i++) begin
      jd_rand_tone t = new();
      t.max_bin = max_bin;
      if (!t.randomize()) jd_rand_stats::fail("scene tone: randomize() failed");
      else if (!t.legal()) jd_rand_stats::fail($sformatf("scene tone breaks its rules: bin %0d", t.bin));
      jd_rand_stats::note("scene_tone");
      jd_rand_stats::note("scene_tone near Nyquist", t.cycles_milli > 400);
      jd_rand_stats::note("scene_tone above 1 rad", t.amplitude_mrad > 1000);
      tone.push_back(t);
    end
  endfunction

  function bit legal();
    return tones >= 1 && tones <= 4 && tone.size() == tones && pol_angle_mrad <= 1571 && pol_phase_mrad <= 6283 &&
        pol_mix_permille <= 1000 && density_permille >= 200 && density_permille <= 1000;
  endfunction

  function bit draw();
    if (!randomize()) begin
      jd_rand_stats::fail("scene: randomize() failed");
      return 0;
    end
    if (!legal()) jd_rand_stats::fail({"scene: draw breaks its rules: ", describe()});
    jd_rand_stats::note("scene");
    jd_rand_stats::note("scene fully polarized", pol_mix_permille == 1000);
    jd_rand_stats::note("scene polarized in X only", pol_mix_permille == 1000 && pol_angle_mrad == 0);
    jd_rand_stats::note("scene polarized in Y only", pol_mix_permille == 1000 && pol_angle_mrad == 1571);
    jd_rand_stats::note("scene sparse scatterers", density_permille == 200);
    jd_rand_stats::note("scene four tones", tones == 4);
    return 1;
  endfunction

  // Load the scene into the synthesizer, with window bin b at fiber position first + 16 b
  function void apply(jd_synth synth, int first);
    synth.tones.delete();
    foreach (tone[i]) begin
      jd_synth::tone_t t;
      t.position = 32'(first + 16 * int'(tone[i].bin));
      t.amplitude = real'(tone[i].amplitude_mrad) / 1000.0;
      t.cycles_per_pulse = real'(tone[i].cycles_milli) / 1000.0;
      t.phase = real'(tone[i].phase_mrad) / 1000.0;
      synth.tones.push_back(t);
    end
    synth.pol_mix = real'(pol_mix_permille) / 1000.0;
    synth.pol_angle = real'(pol_angle_mrad) / 1000.0;
    synth.pol_phase = real'(pol_phase_mrad) / 1000.0;
    synth.density = real'(density_permille) / 1000.0;
  endfunction

  function string describe();
    string text = $sformatf("%0d tones, polarization mix %0d/1000 angle %0d mrad phase %0d mrad, density %0d/1000",
                            tones, pol_mix_permille, pol_angle_mrad, pol_phase_mrad, density_permille);
    foreach (tone[i])
      text = {text, $sformatf(", tone at bin %0d %0d mrad %0d/1000 cycles per pulse", tone[i].bin,
                              tone[i].amplitude_mrad, tone[i].cycles_milli)};
    return text;
  endfunction
endclass
