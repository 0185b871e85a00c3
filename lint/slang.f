// slang options for make lint
-Irtl
-Wextra
-Werror
--error-limit 0

// Verilog-2005 functions build their result bit by bit in a loop, which
// slang cannot prove complete
-Wno-incomplete-return
