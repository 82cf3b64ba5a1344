# Python model checks

PYTESTS += model
model_CMD := $(PYTHON) -m pytest -q dv/model/tests

# RELIABILITY_BLOCKS=N measures N blocks at every point instead of 20,000
PYTESTS += reliability
reliability_CMD = $(PYTHON) dv/model/reliability.py $(if $(RELIABILITY_BLOCKS),--blocks $(RELIABILITY_BLOCKS))
