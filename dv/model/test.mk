# Python model checks

PYTESTS += model
model_CMD := $(PYTHON) -m pytest -q dv/model/tests

# RELIABILITY_BLOCKS=N measures N blocks at every point instead of 20,000
PYTESTS += reliability
reliability_CMD = $(PYTHON) dv/model/reliability.py $(if $(RELIABILITY_BLOCKS),--blocks $(RELIABILITY_BLOCKS))

# The engine's program: the committed table is the generator's output, and the program
# gives the model's key, signature and check codes in the generator's interpreter
PYTESTS += pka_program
pka_program_CMD := $(PYTHON) rtl/pka/pka_program.py --compare --check 2
