// Proof size
+define+GSN_IMG_WIDTH=12
+define+GSN_IMG_HEIGHT=8
+define+GSN_NUM_DISP=8
-F gsn.f
