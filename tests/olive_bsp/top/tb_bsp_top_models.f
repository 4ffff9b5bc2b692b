-f rtl/olive_bsp/olive_bsp.f
tests/olive_bsp/top/olive_bsp_tb_frames_pkg.sv
tests/olive_bsp/top/olive_bsp_tb_node_pkg.sv
tests/olive_bsp/top/olive_bsp_tb_ref_pkg.sv
tests/olive_bsp/top/olive_bsp_tb_env_pkg.sv
tests/olive_bsp/top/olive_bsp_tb_scenarios_pkg.sv
tests/olive_bsp/top/olive_bsp_tb_if.sv
