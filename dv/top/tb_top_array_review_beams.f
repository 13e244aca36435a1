+define+REVIEW_BEAMS
-f dv/top/files.f
dv/top/tb_top_array_review.sv
