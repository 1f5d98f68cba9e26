// dec unit sources
