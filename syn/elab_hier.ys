# run by make elab after read_slang with the layout flow's options (-D SYNTHESIS, --keep-hierarchy):
# no undriven or multiply driven net across the module boundaries that the flattened read hides
hierarchy -check -top wtn_top
proc
opt_clean
check -assert
