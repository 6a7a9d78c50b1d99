# bounded and unbounded proofs of the sequencer and vault port at four ports
# and four queue entries; every property that is not proved fails the target
.PHONY: formal

formal:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh
