+define+DH_K_MAX=16
