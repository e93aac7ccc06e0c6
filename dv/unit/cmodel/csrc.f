dv/cmodel/dh_model.c
dv/cmodel/dh_dpi.c
dv/cmodel/dh_probe.c
dv/cmodel/dh_worst_case.c
dv/cmodel/dh_ml_search.c
dv/cmodel/dh_check_dpi.c
dv/cmodel/dh_self_test_dpi.c
