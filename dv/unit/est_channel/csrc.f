dv/cmodel/dh_est_model.c
dv/cmodel/dh_est_dpi.c
