rtl/front/ks_front_pkg.sv
rtl/front/ks_tag_table.sv
rtl/front/ks_front_csr.sv
rtl/front/ks_front_fetch.sv
rtl/front/ks_front_check.sv
rtl/front/ks_front_post.sv
rtl/front/ks_front_end.sv
rtl/front/ks_host_master.sv
