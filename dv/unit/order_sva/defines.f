// The output buffer depth of the order proof
+define+DH_OUT_DEPTH=4
