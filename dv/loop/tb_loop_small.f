+define+LOOP_ENGINES=1
+define+LOOP_CHANNELS=24
-f dv/loop/files.f
