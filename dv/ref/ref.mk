# ------------------------------------------------------------------------------
# ref.mk
# Reference model self-tests
# ------------------------------------------------------------------------------

TESTS += ref

# Bytecode caches would land beside the sources, which must stay clean.
.PHONY: test-ref
test-ref:
	REF_BUILD=$(or $(BUILD),build)/ref PYTHONDONTWRITEBYTECODE=1 \
	  python3 -m unittest discover -s dv/ref -p 'test_*.py'
