interface rpe_beat_if;
  import rpe_pkg::*;

  beat_t beat;

  modport source(output beat);
  modport sink(input beat);
endinterface
