dv/unit/tb_selftest/tb_nba_order_selftest.sv
