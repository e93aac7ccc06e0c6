dv/cmodel/dh_model.c
dv/cmodel/dh_dpi.c
dv/cmodel/dh_est_model.c
dv/cmodel/dh_est_dpi.c
dv/unit/est_e2e/est_e2e_gen.c
