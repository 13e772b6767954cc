SIM_BUILD_ONLY = --lint-only

# compile and elaborate one testbench without running it
sim-build-%:
	@dir=$$(ls -d dv/unit/$* dv/top/$* 2>/dev/null | head -n 1); \
	if [ -z "$$dir" ]; then echo "no test folder for $*"; exit 1; fi; \
	$(SIM_RUN) $(SIM_BUILD_ONLY) $(SIM_FLAGS) -f $$dir/files.f --top tb_$*
