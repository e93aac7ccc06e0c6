+define+DH_N_ANT=4
+define+DH_K_MAX=12
+define+DH_N_CAND=16
+define+DH_N_TONES=1024
-f rtl/dh_mimo.f
