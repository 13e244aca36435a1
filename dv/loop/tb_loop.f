+define+LOOP_ENGINES=4
+define+LOOP_CHANNELS=96
-f dv/loop/files.f
