+define+REVIEW_RETURN
-f dv/top/files.f
dv/top/tb_top_array_review.sv
