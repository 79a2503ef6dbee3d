# Units laid out by make pnr

# Each unit has a top module, its parameters and any wrapper it needs. The
# sizes are those of the small build, or those of both builds where a unit is
# built per rail or once for the whole block.
LAYOUT_UNITS := newton ramp_rail capping share_demand core_pipe predictor round trim

newton_TOP := msk_alloc_newton
newton_PARAMETERS :=
pnr-newton: RESET_PORT :=

ramp_rail_TOP := msk_ramp_rail
ramp_rail_PARAMETERS := RAIL_CORES=8 NUM_GROUPS=3

capping_TOP := msk_capping_loop_flat
capping_PARAMETERS := NUM_CORES=16 NUM_RAILS=2
capping_SOURCES := layout/msk_capping_loop_flat.sv

share_demand_TOP := msk_alloc_share_demand
share_demand_PARAMETERS := NUM_CORES=16 STEPS=4

core_pipe_TOP := msk_est_core_pipe
core_pipe_PARAMETERS := NUM_CORES=16 NUM_RAILS=2 UNIT_RECIP_W=17

predictor_TOP := msk_alloc_predictor
predictor_PARAMETERS := NUM_CORES=16 NUM_RAILS=2

round_TOP := msk_alloc_round
round_PARAMETERS := NUM_CORES=16 NUM_RAILS=2
pnr-round: RESET_PORT :=

trim_TOP := msk_alloc_trim
trim_PARAMETERS := NUM_CORES=16 NUM_RAILS=2
pnr-trim: RESET_PORT :=
