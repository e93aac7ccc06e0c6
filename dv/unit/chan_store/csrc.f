dv/cmodel/dh_model.c
dv/cmodel/dh_dpi.c
