+define+BHT_STUBS_PER_FRAME=6
+define+BHT_SKEW_BUDGET=4
+define+BHT_SECTOR_FIFO_DEPTH=44
+define+BHT_NUM_COLS=8
+define+BHT_NUM_ROWS=8
+define+BHT_NUM_CANDS=4
+define+BHT_NUM_VERTEX_BINS=32
-f rtl/bht.f
