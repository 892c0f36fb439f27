# UNITS LAID OUT ALONE
# Each unit: its top module, parameters of that module, and the share of the
# core that its cells and macros fill.
PNR_UNITS = bank egress scheduler ingress cellbuf dispatcher qm tracker writer sequencer regs

# The register-file macros bring their pins out on one edge, three M4 tracks
# apart, and leave M4 open for 0.1 um behind that edge, where their M4 supply
# stripes end 0.048 um in. The router lands pin wires in that gap, with
# corner and end-of-line spacing faults at every pin beside a stripe end. It
# routes against copies with M4 blocked over the whole macro, as the RAM
# macros have it, and pnr/platform_drc.tcl checks the finished layout against
# the platform's own views. The placer keeps the halo in front of the pin edge
# only. With 2 um it set macros side by side, pins facing a neighbour's back,
# so a unit with them takes 10 um.
PNR_ROUTING_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# One cell buffer bank, 4,096 rows of 128 bits in RAM macros
PNR_TOP_bank = ytd_ram_1rw
PNR_PARAMETERS_bank = DEPTH=4096 WIDTH=128
PNR_UTILIZATION_bank = 30

# One of the dispatcher's eight egress engines
PNR_TOP_egress = ytd_egress_engine
PNR_PARAMETERS_egress =
PNR_UTILIZATION_egress = 50

# The scheduler's ports carry whole configuration and head interfaces, 37,744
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

# One ingress port. Its configuration input alone carries 32,588 bits, so
# the pins set the die as for the scheduler.
PNR_TOP_ingress = ytd_ingress_port
PNR_PARAMETERS_ingress =
PNR_DIE_ingress = 0 0 320 320
PNR_CORE_ingress = 2 2 318 318
PNR_VERTICAL_PIN_LAYERS_ingress = M5 M7
PNR_PIN_ARGS_ingress = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_ingress = 0.60

# The cell buffer's own logic: free lists, chain RAMs, readers, walkers and
# the slot rotation. Its sixteen banks keep 256 of their 4,096 rows, one
# macro each, so that the buffer is not 256 bank macros.
PNR_TOP_cellbuf = ytd_cell_buffer
PNR_PARAMETERS_cellbuf = BANK_ROWS=256
PNR_MACRO_HALO_cellbuf = 10 10
PNR_UTILIZATION_cellbuf = 30

# The dispatcher with its credit counters, turn logic and eight egress engines
PNR_TOP_dispatcher = ytd_dispatcher
PNR_PARAMETERS_dispatcher =
PNR_MACRO_HALO_dispatcher = 10 10
PNR_DIE_dispatcher = 0 0 340 340
PNR_CORE_dispatcher = 2 2 338 338
PNR_VERTICAL_PIN_LAYERS_dispatcher = M5 M7
PNR_PIN_ARGS_dispatcher = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_dispatcher = 0.60

PNR_TOP_qm = ytd_queue_manager
PNR_PARAMETERS_qm =
PNR_MACRO_HALO_qm = 10 10
PNR_DIE_qm = 0 0 350 350
PNR_CORE_qm = 2 2 348 348
PNR_VERTICAL_PIN_LAYERS_qm = M5 M7
PNR_PIN_ARGS_qm = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_qm = 0.60

PNR_TOP_tracker = ytd_tile_tracker
PNR_PARAMETERS_tracker =
PNR_MACRO_HALO_tracker = 10 10
PNR_DIE_tracker = 0 0 330 330
PNR_CORE_tracker = 2 2 328 328
PNR_VERTICAL_PIN_LAYERS_tracker = M5 M7
PNR_PIN_ARGS_tracker = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_tracker = 0.60

PNR_TOP_writer = ytd_result_writer
PNR_PARAMETERS_writer =
PNR_MACRO_HALO_writer = 10 10
PNR_DIE_writer = 0 0 340 340
PNR_CORE_writer = 2 2 338 338
PNR_VERTICAL_PIN_LAYERS_writer = M5 M7
PNR_PIN_ARGS_writer = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_writer = 0.60

PNR_TOP_sequencer = ytd_frame_sequencer
PNR_PARAMETERS_sequencer =
PNR_MACRO_HALO_sequencer = 10 10
PNR_DIE_sequencer = 0 0 340 340
PNR_CORE_sequencer = 2 2 338 338
PNR_VERTICAL_PIN_LAYERS_sequencer = M5 M7
PNR_PIN_ARGS_sequencer = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_sequencer = 0.60

PNR_TOP_regs = ytd_regs
PNR_PARAMETERS_regs =
PNR_DIE_regs = 0 0 370 370
PNR_CORE_regs = 2 2 368 368
PNR_VERTICAL_PIN_LAYERS_regs = M5 M7
PNR_PIN_ARGS_regs = -min_distance 1 -min_distance_in_tracks
PNR_DENSITY_regs = 0.50

# Reset input of each unit, none for the bank
PNR_RESET_bank =
PNR_RESET_egress = rst_n
PNR_RESET_scheduler = rst_n
PNR_RESET_ingress = rst_n
PNR_RESET_cellbuf = rst_n
PNR_RESET_qm = rst_n
PNR_RESET_tracker = rst_n
PNR_RESET_dispatcher = rst_n
PNR_RESET_writer = rst_n
PNR_RESET_sequencer = rst_n
PNR_RESET_regs = rst_n
