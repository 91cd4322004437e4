// Pulse compressor reference model

class jd_comp_model;
endclass
