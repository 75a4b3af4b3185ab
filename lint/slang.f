// Lint options; every waiver carries its reason on the line above
-Wextra
-Werror
--error-limit=100
// A width cast in parameterized code is needed for some parameter values and redundant for others
-Wno-useless-cast
// A unique case in the package keeps a default that gives the unnamed codes a value
-Wno-case-redundant-default
