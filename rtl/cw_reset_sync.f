// top: cw_reset_sync
rtl/cw_reset_sync.sv
