rtl/warp/asw_warp_pkg.sv
rtl/warp/asw_warp_ctrl.sv
rtl/warp/asw_warp_walk.sv
rtl/warp/asw_warp_homography.sv
rtl/warp/asw_warp_project.sv
rtl/warp/asw_warp_vec_prep.sv
rtl/warp/asw_warp_vec_tag.sv
rtl/warp/asw_warp_vec_data.sv
rtl/warp/asw_warp_sample.sv
rtl/warp/asw_warp_filter.sv
rtl/warp/asw_warp.sv
