`verilator_config

hier_block -module "plt_buf"
