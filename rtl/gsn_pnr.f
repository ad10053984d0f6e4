// Layout size
+define+GSN_IMG_WIDTH=640
+define+GSN_IMG_HEIGHT=1200
+define+GSN_NUM_DISP=32
-F gsn.f
