// The sorter size of the proof
+define+DH_K_MAX=4
