// Transmitted waveform reference model

class jd_dac_model;
endclass
