+define+DH_N_ANT=4
+define+DH_N_TONES=1024
-f rtl/dh_est.f
