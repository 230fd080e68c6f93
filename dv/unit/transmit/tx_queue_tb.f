../../../rtl/lrc_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/sim/sim.f
../../../rtl/transmit/lrc_tx_queue.sv
lrc_tx_queue_tb.sv
