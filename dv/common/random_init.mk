# Random initial state of a Verilator run

# Seed it from the seed name. Verilator picks a seed of its own for 0, so the
# number is kept in 1 to 2147483646.
seed_number = $$(( $$(printf '%s' '$(1)' | cksum | cut -d' ' -f1) % 2147483646 + 1 ))
random_init = +verilator+rand+reset+2 +verilator+seed+$(call seed_number,$(1))
