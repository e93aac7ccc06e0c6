dv/cmodel/dh_model.c
dv/cmodel/dh_dpi.c
dv/cmodel/dh_ml_search.c
dv/cmodel/dh_ml_dpi.c
