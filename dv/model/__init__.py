# Reference model of Onehunga-IMC
