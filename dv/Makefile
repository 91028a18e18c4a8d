.PHONY: test
test:
	@echo "dv: no tests exist yet" >&2
	@exit 1
