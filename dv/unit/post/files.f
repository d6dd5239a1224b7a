+incdir+dv/model/slot
+incdir+dv/unit/post
-f rtl/post/bmcd_post.f
dv/checkers/bmcd_post_checker.sv
dv/model/bmcd_model_pkg.sv
dv/model/slot/bmcd_slot_pkg.sv
dv/unit/post/bmcd_post_tb_if.sv
dv/unit/post/bmcd_post_tb_pkg.sv
dv/unit/post/tb_bmcd_post.sv
