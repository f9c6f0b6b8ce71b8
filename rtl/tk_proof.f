// Proof build of tk_top: 2 tiles, 2 towers, 2 neurons per core
+define+TK_PROOF
-f rtl/tk_top.f
