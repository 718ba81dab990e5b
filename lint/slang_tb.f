// slang on the testbenches, with its default warnings
-Werror
