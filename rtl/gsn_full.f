// Full size
+define+GSN_IMG_WIDTH=1920
+define+GSN_IMG_HEIGHT=1200
+define+GSN_NUM_DISP=128
-F gsn.f
