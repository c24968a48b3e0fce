# bound checkers of this area
