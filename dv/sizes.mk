# RTL parameters of each size the testbench is built for
# full is the design's own default. mid keeps every unit's structure and all
# eight banks at an eighth of the files. reduced is the top of the layout.
# proof is the size of the formal proofs.
SIZES := full mid reduced proof

SIZE_full := NUM_CORES=128 FILES_PER_CORE=4 NUM_IDS=1024 NUM_BANKS=8 NUM_WIRED=256 \
	NUM_CORE_SETS=16
SIZE_mid := NUM_CORES=16 FILES_PER_CORE=4 NUM_IDS=1024 NUM_BANKS=8 NUM_WIRED=256 \
	NUM_CORE_SETS=16
SIZE_reduced := NUM_CORES=1 FILES_PER_CORE=4 NUM_IDS=1024 NUM_BANKS=1 NUM_WIRED=4 \
	NUM_CORE_SETS=2
SIZE_proof := NUM_CORES=1 FILES_PER_CORE=2 NUM_IDS=64 NUM_BANKS=2 NUM_WIRED=2 \
	NUM_CORE_SETS=1
