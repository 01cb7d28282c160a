[gold]
read_slang --top jt_shp_upd -G NUM_QUEUES=4096 gold/shaper/jt_shp_pkg.sv gold/shaper/jt_shp_upd_cost.sv gold/shaper/jt_shp_upd.sv
prep -flatten -top jt_shp_upd
memory_map
opt
async2sync

[gate]
read_slang --top jt_shp_upd -G NUM_QUEUES=4096 gate/shaper/jt_shp_pkg.sv gate/shaper/jt_shp_upd_cost.sv gate/shaper/jt_shp_upd.sv
prep -flatten -top jt_shp_upd
memory_map
opt
async2sync

[strategy sat]
use sat
depth 5
