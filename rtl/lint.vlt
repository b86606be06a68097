`verilator_config

// The package holds constants for every unit and for software-visible
// encodings, so a build that leaves one unused is expected.
lint_off -rule UNUSEDPARAM -file "*/rtl/ev_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/ev_pkg.sv"

// The LSU uses one read ID and one write ID, so the returned IDs carry no
// information, and bit 0 of RRESP and BRESP only tells OKAY from EXOKAY, which
// are both a success for a master that never issues exclusive accesses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ev_axi_if.sv" -match "*'b_id'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ev_axi_if.sv" -match "*'r_id'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ev_axi_if.sv" -match "*'b_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ev_axi_if.sv" -match "*'r_resp'*"
