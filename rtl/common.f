rtl/common/grf_ram_sp.v
rtl/common/grf_ram_2p.v
rtl/common/grf_clkgate.v
rtl/common/grf_reset_sync.v
rtl/common/grf_fifo.v
