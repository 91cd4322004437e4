// Top-level environment

class jd_env;
  jd_apb_driver apb;
  jd_axi_mem mem;
  jd_axis_sink sink;
  jd_ser_decoder launch_pin;
  jd_ser_decoder pps_pin;
  jd_pps_source pps_ref;
  jd_synth synth;
  jd_converter adc;
  jd_front_model front;
  jd_comp_model comp;
  jd_ref_model model;
  jd_scoreboard sb;

  // Bin samples of the last modelled pulse (compressed in chirp mode) and their overrange flags
  real bin_xr[];
  real bin_xi[];
  real bin_yr[];
  real bin_yi[];
  bit bin_ovr[];

  // Inputs towards the block for the next cycle
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_x;
  logic [AdcLanes-1:0][AdcWidth-1:0] adc_y;
  logic [SerBins-1:0] pps_word;

  // Interrupt output as sampled at the last edge
  logic irq;
  logic [AdcLanes-1:0][AomDacWidth-1:0] aom_dac;

  // Samples as driven, for the models
  bit record_adc;
  longint adc_log_start;
  shortint adc_log_x[$];
  shortint adc_log_y[$];

  longint unsigned cycle;
  longint cycle_r;
  bit prev_reset;
  int unsigned ser_latency;
  int unsigned launches_seen;
  bit in_reset;

  function new(longint unsigned seed, int unsigned ser_latency, int unsigned des_latency);
    apb = new();
    mem = new(seed + 1);
    sink = new(seed + 2);
    launch_pin = new(ser_latency);
    pps_pin = new(ser_latency);
    pps_ref = new(des_latency);
    synth = new(seed + 3);
    adc = new(seed + 4, synth);
    front = new();
    comp = new();
    model = new(front);
    model.comp = comp;
    sb = new();
    this.ser_latency = ser_latency;
    prev_reset = 1;
    adc_x = '0;
    adc_y = '0;
    pps_word = '0;
    cycle = 0;
  endfunction

  // Model one accepted launch in launch order in either mode, from the launch edge's port position (its pin
  // position less the serializer latency). Bins listed in stream_bad got a streamer status other than HIT.
  function jd_expected model_launch(jd_pulse_cfg cfg, longint launch_pos, ref bit stream_bad[]);
    front.run(cfg, launch_pos, adc_log_start, adc_log_x, adc_log_y, bin_xr, bin_xi, bin_yr, bin_yi, bin_ovr);
    if (cfg.chirp) model.compress(cfg, bin_xr, bin_xi, bin_yr, bin_yi, bin_ovr);
    return model.run_pulse(cfg, bin_xr, bin_xi, bin_yr, bin_yi, bin_ovr, stream_bad);
  endfunction

  // Reset every partner together with the block
  function void reset(bit cut_frame);
    apb.reset();
    mem.reset();
    sink.reset(cut_frame);
    launch_pin.reset();
    pps_pin.reset();
  endfunction

  // Advance one edge; arguments are the block's outputs sampled at this edge
  function void tick(bit rst_active, logic pready, logic [31:0] prdata, logic pslverr, axi_req_t axi,
                     axis_t axis, logic [SerBins-1:0] launch_word, logic [SerBins-1:0] pps_out_word);
    cycle++;
    in_reset = rst_active;
    if (prev_reset && !rst_active) begin
      cycle_r = longint'(cycle) + 1;
      front.cycle_r = cycle_r;
    end
    prev_reset = rst_active;
    if (rst_active) begin
      mem.reset();
    end else begin
      apb.tick(pready, prdata, pslverr, cycle);
      mem.tick(axi, cycle);
      sink.tick(axis, cycle);
    end

    // Decode the pins of the word that was on the port during the last cycle
    launch_pin.tick(launch_word, cycle - 1);
    pps_pin.tick(pps_out_word, cycle - 1);

    // Keep words sampled in reset from the synthesizer, so its pulse count and draws start at the first launch
    while (launches_seen < launch_pin.rises.size()) begin
      if (!rst_active) synth.launch(launch_pin.rises[launches_seen]);
      launches_seen++;
    end

    // Drive the converter words of this cycle
    for (int lane = 0; lane < AdcLanes; lane++) begin
      logic signed [AdcWidth-1:0] x, y;
      longint q = longint'(cycle) * SerBins + 4 * lane;
      adc.sample(q, x, y);
      adc_x[lane] = x;
      adc_y[lane] = y;
      if (record_adc) begin
        if (adc_log_x.size() == 0) adc_log_start = q;
        adc_log_x.push_back(shortint'(x));
        adc_log_y.push_back(shortint'(y));
      end
    end
    pps_word = pps_ref.word(cycle);
  endfunction
endclass
