-f rtl/post/bmcd_post.f
dv/checkers/bmcd_post_checker.sv
dv/smoke/post/tb_post.sv
