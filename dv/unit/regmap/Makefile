test:
	python3 check_header.py
	gcc -std=c99 -Wall -Werror -fsyntax-only -x c ../../../sw/include/fl2_regs.h
