`verilator_config

// Register files without reset leave their rst port unconnected inside
lint_off -rule UNUSEDSIGNAL -file "*/orb_regfile.v" -match "*'rst'*"
