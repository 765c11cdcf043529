# Layout units that are not taken from the 4-port build as it stands

# Port die units
# The port die of the 4-port size, where the register block carries the
# link registers of the die build.
PORT_DIE_UNITS := lpps_lane_group lpps_csr_port_die lpps_port_die_plane

$(foreach unit,$(PORT_DIE_UNITS),$(eval UNIT_LIST_$(unit) := rtl/lpps_port_die_layout.f))

UNIT_TOP_lpps_csr_port_die    := lpps_csr
UNIT_PARAMS_lpps_csr_port_die := DIE_BUILD 1

# Plane die units
# The plane of the die build, with 11-cell crosspoints in register files.
# The plane die's link endpoints are the units lpps_link_rx and lpps_link_tx,
# and its register block is lpps_plane_csr.
UNIT_TOP_lpps_plane_die_plane    := lpps_plane
UNIT_PARAMS_lpps_plane_die_plane := XP_CELLS 11
