# PYTHON ENVIRONMENT
# The case checks import NumPy and SciPy. They run in an environment of their own under the
# build folder, made from whatever python3 comes first on PATH, so that every run imports the
# same versions and none depends on what was installed into a system interpreter by hand.
# Sub-makes with another build folder inherit the environment through the exported path.
PYTHON_ENV ?= $(abspath $(or $(BUILD),build))/python
export PYTHON_ENV
PYTHON := $(PYTHON_ENV)/bin/python
PYTHON_REQUIREMENTS := dv/scripts/requirements.txt
PYTHON_READY = $(PYTHON_ENV)/ready

.PHONY: python-env

python-env: $(PYTHON_READY)

$(PYTHON_READY): $(PYTHON_REQUIREMENTS)
	@rm -rf $(PYTHON_ENV)
	@python3 -m venv $(PYTHON_ENV) || \
	  { echo "python-env: python3 -m venv failed"; exit 1; }
	@$(PYTHON) -m pip install --quiet --no-cache-dir --disable-pip-version-check \
	  -r $(PYTHON_REQUIREMENTS) || \
	  { echo "python-env: installing $(PYTHON_REQUIREMENTS) failed"; exit 1; }
	@$(PYTHON) -c 'import numpy, scipy; print("python-env:", numpy.__version__, scipy.__version__)' || \
	  { echo "python-env: NumPy or SciPy does not import after the install"; exit 1; }
	@touch $@

model_scipy: $(PYTHON_READY)
