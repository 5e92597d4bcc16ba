# Names in the last column of doc/design_review.rst against the targets, test lists and checkers

TOP_TESTS += test-review

.PHONY: test-review

test-review:
	python3 scripts/review_check.py --review doc/design_review.rst --verification doc/verification.rst
