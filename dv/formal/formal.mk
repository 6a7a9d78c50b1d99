# bounded and unbounded proofs of the sequencer and vault port at four ports
# and four queue entries; every property that is not proved fails the target
.PHONY: formal formal-engine

formal:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh

# the assembled engine, outside CI
formal-engine:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh engine:reach engine:safety engine:progress
