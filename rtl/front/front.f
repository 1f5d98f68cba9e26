rtl/front/ks_host_master.sv
