UNIT_TESTS += ls_release ls_release_clear
ls_release_TOP := tb_ls_release
ls_release_FILES := rtl/lockstep/rzf_ls_release.v dv/unit/ls_release/tb_ls_release.sv
# Expected values are compared as plain integers against narrower ports.
ls_release_ARGS := -Wno-WIDTHEXPAND

# The same run, also asking that nothing is offered in a clear cycle
ls_release_clear_TOP := tb_ls_release
ls_release_clear_FILES := $(ls_release_FILES)
ls_release_clear_ARGS := $(ls_release_ARGS)
ls_release_clear_PLUSARGS := +clear_offer

# The same run with planted flips of the entries, the held copy and the control flops
UNIT_TESTS += ls_release_flips
ls_release_flips_TOP := tb_ls_release
ls_release_flips_FILES := $(ls_release_FILES)
ls_release_flips_ARGS := $(ls_release_ARGS)
ls_release_flips_PLUSARGS := +flips
