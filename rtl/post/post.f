rtl/post/cnk_post_pkg.sv
rtl/post/cnk_post_queue.sv
rtl/post/cnk_post_lr.sv
rtl/post/cnk_post_fill.sv
rtl/post/cnk_post_bank.sv
rtl/post/cnk_post_rows.sv
rtl/post/cnk_post_median.sv
rtl/post/cnk_post_guide.sv
rtl/post/cnk_post_emit.sv
rtl/post/cnk_post.sv
