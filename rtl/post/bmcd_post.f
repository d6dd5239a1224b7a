+incdir+rtl/post
rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_fifo.v
rtl/macros/bmcd_fakeram_model.v
rtl/macros/bmcd_fakeregfile_model.v
rtl/post/bmcd_post_adder_tree.v
rtl/post/bmcd_post_fir.v
rtl/post/bmcd_post_rotator.v
rtl/post/bmcd_post_issue.v
rtl/post/bmcd_post_output.v
rtl/post/bmcd_post_lane.v
rtl/post/bmcd_post_corner_turn.v
rtl/post/bmcd_post_erasure.v
rtl/post/bmcd_post_intake.v
rtl/post/bmcd_post.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_64x22.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
