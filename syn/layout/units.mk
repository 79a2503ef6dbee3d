# Units laid out by make pnr

# Each unit has a top module and its parameters. A unit with WRAPS is the
# block of that name laid out through its generated flat-port wrapper,
# syn/layout/<block>_flat.sv. A unit without a reset port sets RESET_PORT
# empty. syn/layout/README.rst says why each size stands for its block.
LAYOUT_UNITS := thermal droop idle capping sequencer regblock rail_model ramp \
	estimator telemetry \
	alloc_sequencer alloc_inputs demand_ceiling railsum predictor output \
	trim round share scan pricer lanes

SMALL_BUILD := NUM_CORES=16 NUM_RAILS=2
REDUCED_BUILD := NUM_CORES=8 NUM_RAILS=1

# Blocks, whole at the small build's size
thermal_TOP := msk_thermal_flat
thermal_WRAPS := msk_thermal
thermal_PARAMETERS := $(SMALL_BUILD)

droop_TOP := msk_droop_response_flat
droop_WRAPS := msk_droop_response
droop_PARAMETERS := $(SMALL_BUILD)

idle_TOP := msk_idle_states_flat
idle_WRAPS := msk_idle_states
idle_PARAMETERS := $(SMALL_BUILD)

capping_TOP := msk_capping_loop_flat
capping_WRAPS := msk_capping_loop
capping_PARAMETERS := $(SMALL_BUILD)

sequencer_TOP := msk_opp_sequencer_flat
sequencer_WRAPS := msk_opp_sequencer
sequencer_PARAMETERS := $(SMALL_BUILD)

regblock_TOP := msk_regblock_flat
regblock_WRAPS := msk_regblock
regblock_PARAMETERS := $(SMALL_BUILD) NUM_EVENTS=8

rail_model_TOP := msk_rail_model_flat
rail_model_WRAPS := msk_rail_model
rail_model_PARAMETERS := $(SMALL_BUILD)

ramp_TOP := msk_ramp_limiter_flat
ramp_WRAPS := msk_ramp_limiter
ramp_PARAMETERS := $(SMALL_BUILD)

estimator_TOP := msk_power_estimator_flat
estimator_WRAPS := msk_power_estimator
estimator_PARAMETERS := $(SMALL_BUILD) NUM_EVENTS=8

# Blocks, whole at one rail
telemetry_TOP := msk_telemetry_flat
telemetry_WRAPS := msk_telemetry
telemetry_PARAMETERS := $(REDUCED_BUILD)

# Budget allocator, unit by unit at the small build's size
alloc_sequencer_TOP := msk_alloc_sequencer
alloc_sequencer_PARAMETERS := $(SMALL_BUILD)

alloc_inputs_TOP := msk_alloc_inputs_flat
alloc_inputs_WRAPS := msk_alloc_inputs
alloc_inputs_PARAMETERS := $(SMALL_BUILD) NUM_EVENTS=8

demand_ceiling_TOP := msk_alloc_demand_ceiling
demand_ceiling_PARAMETERS := $(SMALL_BUILD)
pnr-demand_ceiling: RESET_PORT :=

railsum_TOP := msk_alloc_railsum
railsum_PARAMETERS := $(SMALL_BUILD) IN_W=24
pnr-railsum: RESET_PORT :=

predictor_TOP := msk_alloc_predictor
predictor_PARAMETERS := $(SMALL_BUILD)

output_TOP := msk_alloc_output
output_PARAMETERS := $(SMALL_BUILD)

trim_TOP := msk_alloc_trim
trim_PARAMETERS := $(SMALL_BUILD)
pnr-trim: RESET_PORT :=

round_TOP := msk_alloc_round
round_PARAMETERS := $(SMALL_BUILD)
pnr-round: RESET_PORT :=

share_TOP := msk_alloc_share
share_PARAMETERS := $(SMALL_BUILD)

scan_TOP := msk_alloc_scan
scan_PARAMETERS := $(SMALL_BUILD)

pricer_TOP := msk_alloc_pricer
pricer_PARAMETERS := TAG_W=5

lanes_TOP := msk_alloc_lanes
lanes_PARAMETERS := $(SMALL_BUILD)
