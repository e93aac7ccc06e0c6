dv/cmodel/dh_est_model.c
dv/cmodel/dh_est_dpi.c
dv/unit/est_top/est_top_gen.c
