# UNITS LAID OUT ALONE
# Each unit: its top module, parameters of that module, and the share of the
# core that its cells and macros fill.
PNR_UNITS = bank egress scheduler

# Units synthesized alone under the layout SDC (make pnr-synth-UNIT) and not
# yet laid out
SYNTH_UNITS_ALONE = ingress cellbuf qm tracker dispatcher writer sequencer regs

# One cell buffer bank, 4,096 rows of 128 bits in RAM macros
PNR_TOP_bank = ytd_ram_1rw
PNR_PARAMETERS_bank = DEPTH=4096 WIDTH=128
PNR_UTILIZATION_bank = 30

# One of the dispatcher's eight egress engines
PNR_TOP_egress = ytd_egress_engine
PNR_PARAMETERS_egress =
PNR_UTILIZATION_egress = 50

# The scheduler's ports carry whole configuration and head interfaces, 36,712
# bits of which most are never read. Their pins, one track apart, set the die.
# Vertical pins also go on M7, so the die is 350 um and not 470 um. M6 takes
# no pins because the power grid brings its M6 straps out on the side edges.
PNR_TOP_scheduler = ytd_scheduler
PNR_PARAMETERS_scheduler =
PNR_DIE_scheduler = 0 0 350 350
PNR_CORE_scheduler = 2 2 348 348
PNR_VERTICAL_PIN_LAYERS_scheduler = M5 M7
PNR_PIN_ARGS_scheduler = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_scheduler = 0.60

# Reset input of each unit, none for the bank
PNR_RESET_bank =
PNR_RESET_egress = rst_n
PNR_RESET_scheduler = rst_n

# Units synthesized alone, with their reset input
PNR_TOP_ingress = ytd_ingress_port
PNR_TOP_cellbuf = ytd_cell_buffer
PNR_TOP_qm = ytd_queue_manager
PNR_TOP_tracker = ytd_tile_tracker
PNR_TOP_dispatcher = ytd_dispatcher
PNR_TOP_writer = ytd_result_writer
PNR_TOP_sequencer = ytd_frame_sequencer
PNR_TOP_regs = ytd_regs
PNR_RESET_ingress = rst_n
PNR_RESET_cellbuf = rst_n
PNR_RESET_qm = rst_n
PNR_RESET_tracker = rst_n
PNR_RESET_dispatcher = rst_n
PNR_RESET_writer = rst_n
PNR_RESET_sequencer = rst_n
PNR_RESET_regs = rst_n
