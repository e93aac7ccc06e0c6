dv/cmodel/dh_model.c
dv/cmodel/dh_dpi.c
dv/cmodel/dh_probe.c
dv/cmodel/dh_probe_dpi.c
