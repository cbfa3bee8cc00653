# Top-level tests

.PHONY: test-top test-top-large test-top-small test-top-reduced

test-top: test-top-large test-top-small

test-top-large:
	@dv/run_top.sh large

test-top-small:
	@dv/run_top.sh small

# The reduced build runs its own list outside make test
test-top-reduced:
	@dv/run_top.sh reduced
